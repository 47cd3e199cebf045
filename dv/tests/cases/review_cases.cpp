// =============================================================================
// review_cases.cpp : Directed cases for snoop, install, state and scrub meets
// =============================================================================
#include <vector>

#include "case_tools.h"
#include "env.h"
#include "inject.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x800a0000ull;
constexpr uint64_t kWayStride = 0x2000ull;  // 128 sets of 64 bytes
constexpr int kSetWays = 8;

// A clean line whose word 0 holds a double-bit error, flipped in the install
// of its fill. The scrubber is stopped first.
bool clean_line_with_error(Env& env, uint64_t line_addr, int thread) {
  env.ref.provoked.ecc = true;
  env.apb_write(reg::kCtrl, 0);
  env.apb_write(reg::kErrStatus, 1);
  if (!arm(env, reg::kInjData, 3, 5, 66)) return false;
  OpP fill = env.do_load(thread, line_addr + 8);
  if (!injected(env)) return false;
  EXPECT(env, fill->ld_rsp.status == LD_OK, "fill load of word 1 returned %s", status_name(fill->ld_rsp.status));
  env.wait_idle();
  return !Log::get().stopped();
}

// Scrub every line at the shortest interval until DATA_UE has risen
bool scrub_until_error(Env& env, uint64_t limit) {
  const uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));
  env.apb_write(reg::kScrubInterval, 1);
  env.apb_write(reg::kCtrl, 1);
  const uint64_t end = env.cycle() + limit;
  while (env.cycle() < end && !Log::get().stopped()) {
    if (read(env, reg::cnt_err(reg::kDataUe)) != ue0) {
      env.apb_write(reg::kCtrl, 0);
      return true;
    }
    env.run(16);
  }
  STV_FAIL(env.cycle(), "the scrubber did not report the double-bit error within %llu cycles",
           (unsigned long long)limit);
  return false;
}

// L1 requests on one line, counted through the home node's observer
struct RequestCounter {
  uint64_t line = 0;
  int count = 0;
  std::vector<int> ops;
};

void watch_requests(Env& env, RequestCounter& counter) {
  auto previous = env.home.on_l1_request;
  env.home.on_l1_request = [previous, &counter](uint64_t cycle, const FabReq& req) {
    if (previous) previous(cycle, req);
    if (req.line == counter.line && req.resend == 0) {
      counter.count++;
      counter.ops.push_back(req.op);
    }
  };
}

uint64_t snoop_answers(Env& env) {
  const HomeStats& stats = env.home.stats();
  return stats.srsp[0] + stats.srsp[1] + stats.srsp[2];
}

// Send a snoop from the home node and run until the L1 has answered it
bool snoop_and_wait(Env& env, int op, uint64_t addr) {
  const uint64_t before = snoop_answers(env);
  env.home.send_snoop_to_l1(op, line_of(addr), env.cycle());
  return env.run_until([&] { return snoop_answers(env) > before; }, 2000, "snoop answer");
}

}  // namespace

// =============================================================================
// Install sequences
// =============================================================================
// A shared line L has an UPGRADE outstanding when a load finds a double-bit
// error in it. The clean line is invalidated without notice, so the home
// node still counts the L1 as a sharer. A fill of M in the same full set
// takes the freed way before the UPGRADE is answered. The dataless GRANT_E
// for L must not give M exclusive rights: a later store to M, which was
// granted shared, still needs its own UPGRADE or RD_UNIQUE (section 4.5).
STV_TEST(review_upgrade_after_ue_invalidate) {
  bring_up(env);
  env.home.config().grant_e_alone = false;

  const uint64_t l = kBase;
  const uint64_t m = kBase + kWayStride * kSetWays;
  if (!clean_line_with_error(env, l, 1)) return;

  // Fill the other seven ways of the set, all shared
  for (int way = 1; way < kSetWays; ++way) {
    env.do_load(1, kBase + kWayStride * uint64_t(way));
  }
  env.wait_idle();

  // The UPGRADE of L waits long at the home node
  RequestCounter on_l;
  on_l.line = line_of(l);
  watch_requests(env, on_l);
  env.home.config().latency_min = 600;
  env.home.config().latency_max = 600;
  OpP store_l = env.core.store(0, l + 8, 0x1111222233334444ull);
  env.run(30);
  EXPECT(env, on_l.count == 1 && on_l.ops[0] == REQ_UPGRADE, "store to shared L sent %d requests, op %d",
         on_l.count, on_l.count ? on_l.ops[0] : -1);
  env.home.config().latency_min = 10;
  env.home.config().latency_max = 20;

  // Word 0 of L is uncorrectable, so the clean line is dropped
  OpP bad = env.core.load(1, l);
  env.run_until([&] { return bad->replays > 0 || bad->done; }, 200, "load of the bad word");
  EXPECT(env, bad->replays > 0, "load of the uncorrectable word of clean L was not replayed");

  // M takes the freed way while the UPGRADE of L is outstanding
  OpP fill_m = env.core.load(1, m);
  env.wait(fill_m, 400);
  EXPECT(env, fill_m->done && fill_m->ld_rsp.status == LD_OK, "fill of M returned %s",
         status_name(fill_m->ld_rsp.status));
  printf("review_upgrade_after_ue_invalidate: M filled in cycle %llu, UPGRADE of L still outstanding\n",
         (unsigned long long)env.cycle());
  env.wait(store_l, 2000);
  env.wait(bad, 2000);
  env.wait_idle();

  // M was granted shared, so its store must ask the home node first
  RequestCounter on_m;
  on_m.line = line_of(m);
  watch_requests(env, on_m);
  env.do_store(1, m, 0x5555666677778888ull);
  env.run(200);
  env.wait_idle();
  printf("review_upgrade_after_ue_invalidate: store to shared M sent %d requests\n", on_m.count);
  EXPECT(env, on_m.count >= 1,
         "store to M, granted shared, was performed without an UPGRADE or RD_UNIQUE (M became exclusive "
         "through the UPGRADE of L)");
  OpP check = env.do_load(0, m);
  EXPECT(env, check->ld_rsp.status == LD_OK, "load of M returned %s", status_name(check->ld_rsp.status));
}

// The same set and fills without the UPGRADE of L. M takes the way that the
// double-bit error freed, and its store asks the home node for ownership.
STV_TEST(review_upgrade_after_ue_invalidate_control) {
  bring_up(env);
  env.home.config().grant_e_alone = false;

  const uint64_t l = kBase;
  const uint64_t m = kBase + kWayStride * kSetWays;
  if (!clean_line_with_error(env, l, 1)) return;
  for (int way = 1; way < kSetWays; ++way) {
    env.do_load(1, kBase + kWayStride * uint64_t(way));
  }
  env.wait_idle();

  OpP bad = env.core.load(1, l);
  env.run_until([&] { return bad->replays > 0 || bad->done; }, 200, "load of the bad word");
  EXPECT(env, bad->replays > 0, "load of the uncorrectable word of clean L was not replayed");
  OpP fill_m = env.core.load(1, m);
  env.wait(fill_m, 400);
  env.wait(bad, 2000);
  env.wait_idle();

  RequestCounter on_m;
  on_m.line = line_of(m);
  watch_requests(env, on_m);
  env.do_store(1, m, 0x5555666677778888ull);
  env.run(200);
  env.wait_idle();
  printf("review_upgrade_after_ue_invalidate_control: store to shared M sent %d requests\n", on_m.count);
  EXPECT(env, on_m.count >= 1, "store to M, granted shared, was performed without an UPGRADE or RD_UNIQUE");
}

// =============================================================================
// Victim buffer swap-back
// =============================================================================
// Thread 0 writes ten lines of one set in a transaction, so two of them move
// to the victim buffer, and then loads one of those back. An SNP_INV of
// that line, answered before the TXEND is presented, meets a write-set line
// on its way from the victim buffer to the L1 and must abort the
// transaction with CONFLICT_EXT (sections 5.3 and 5.5, and the meeting of a
// W-line eviction with an incoming invalidate in section 8). The snoop is
// sent 0 to 31 cycles after the load.
STV_TEST(review_swap_back_snoop) {
  bring_up(env);
  int lost = 0, rounds = 0;
  for (int round = 0; round < 64 && !Log::get().stopped(); ++round) {
    const uint64_t set_base = kBase + 0x40 * uint64_t(round + 2);
    const int offset = round / 2;
    const int target = round % 2;
    env.do_tx(0, OP_TXBEGIN);
    for (int way = 0; way < kSetWays + 2; ++way) {
      env.do_store(0, set_base + kWayStride * uint64_t(way), 0xa0000000ull + uint64_t(round * 16 + way));
    }
    env.run(200);
    env.wait_idle();
    const uint64_t snooped = set_base + kWayStride * uint64_t(target);
    OpP first = env.core.load(0, snooped);
    env.run(uint64_t(offset));
    snoop_and_wait(env, SNP_INV, snooped);
    env.wait(first, 4000);
    OpP end = env.do_tx(0, OP_TXEND);
    env.wait_idle();
    ++rounds;
    if (end->tx_rsp.status != TX_ABORTED || end->tx_rsp.cause != CAUSE_CONFLICT_EXT) {
      ++lost;
      printf("review_swap_back_snoop: round %d, SNP_INV of line 0x%llx %d cycles after its load, TXEND status %d "
             "cause %d\n",
             round, (unsigned long long)snooped, offset, end->tx_rsp.status, end->tx_rsp.cause);
    }
  }
  printf("review_swap_back_snoop: %d of %d answered snoops left the transaction alive\n", lost, rounds);
  EXPECT(env, lost == 0, "%d SNP_INV of a write-set line on its way back from the victim buffer did not abort "
                         "the transaction",
         lost);
}

// =============================================================================
// Scrubber
// =============================================================================
// The scrubber finds a double-bit error in the clean shared line L and
// invalidates it while the UPGRADE of L waits at the home node. A fill of M
// in the same full set takes the freed way, and the store to M, which was
// granted shared, must still ask for ownership (section 4.5).
STV_TEST(review_upgrade_after_scrub_invalidate) {
  bring_up(env);
  env.home.config().grant_e_alone = false;

  const uint64_t l = kBase + 0x40;
  const uint64_t m = l + kWayStride * kSetWays;
  if (!clean_line_with_error(env, l, 1)) return;
  for (int way = 1; way < kSetWays; ++way) {
    env.do_load(1, l + kWayStride * uint64_t(way));
  }
  env.wait_idle();

  RequestCounter on_l;
  on_l.line = line_of(l);
  watch_requests(env, on_l);
  env.home.config().latency_min = 3000;
  env.home.config().latency_max = 3000;
  OpP store_l = env.core.store(0, l + 8, 0x1111222233334444ull);
  env.run(30);
  EXPECT(env, on_l.count == 1 && on_l.ops[0] == REQ_UPGRADE, "store to shared L sent %d requests, op %d",
         on_l.count, on_l.count ? on_l.ops[0] : -1);
  env.home.config().latency_min = 10;
  env.home.config().latency_max = 20;
  if (!scrub_until_error(env, 1500)) return;

  OpP fill_m = env.core.load(1, m);
  env.wait(fill_m, 400);
  EXPECT(env, fill_m->done && fill_m->ld_rsp.status == LD_OK, "fill of M returned %s",
         status_name(fill_m->ld_rsp.status));
  printf("review_upgrade_after_scrub_invalidate: M filled in cycle %llu\n", (unsigned long long)env.cycle());
  env.run(3200);
  env.wait(store_l, 2000);
  env.wait_idle();

  RequestCounter on_m;
  on_m.line = line_of(m);
  watch_requests(env, on_m);
  env.do_store(1, m, 0x5555666677778888ull);
  env.run(200);
  env.wait_idle();
  printf("review_upgrade_after_scrub_invalidate: store to shared M sent %d requests\n", on_m.count);
  EXPECT(env, on_m.count >= 1,
         "store to M, granted shared, was performed without an UPGRADE or RD_UNIQUE (M became exclusive "
         "through the UPGRADE of L)");
}

// Thread 0 reads word 1 of a clean line in a transaction, and the scrubber
// then finds a double-bit error in word 0 and invalidates the line. The R
// bit moves to the signature of thread 0 (sections 5.4 and 9.2), so a
// SNP_INV of the line aborts thread 0 with CONFLICT_EXT.
STV_TEST(review_scrub_invalidate_signature) {
  bring_up(env);
  const uint64_t l = kBase + 0x80;
  if (!clean_line_with_error(env, l, 1)) return;
  env.do_tx(0, OP_TXBEGIN);
  OpP rd = env.do_load(0, l + 8);
  EXPECT(env, rd->ld_rsp.status == LD_OK, "tracked load of word 1 returned %s", status_name(rd->ld_rsp.status));
  if (!scrub_until_error(env, 6000)) return;
  snoop_and_wait(env, SNP_INV, l);
  env.run(20);
  OpP stat = env.do_tx(0, OP_TXSTAT);
  EXPECT(env, stat->tx_rsp.status == TX_ABORTED && stat->tx_rsp.cause == CAUSE_CONFLICT_EXT &&
                  stat->tx_rsp.conflict_addr == l,
         "TXSTAT after the SNP_INV returned status %d cause %d address 0x%llx, ABORTED CONFLICT_EXT at 0x%llx "
         "expected",
         stat->tx_rsp.status, stat->tx_rsp.cause, (unsigned long long)stat->tx_rsp.conflict_addr,
         (unsigned long long)l);
  env.do_tx(0, OP_TXABORT);
  env.wait_idle();
}

// =============================================================================
// Line-state array
// =============================================================================
// With both threads idle, an upset sets the R bit of thread 1 in the state
// word of line L as L is installed. The word fails parity, no transaction is
// running to abort, and the line is written back poisoned and invalidated
// (section 9.2). Thread 1 then starts a transaction that never touches L. A
// SNP_INV of L meets nothing of that transaction and must not abort it
// (sections 5.3 and 5.4).
STV_TEST(review_state_upset_idle_reader) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  const uint64_t l = kBase + 0xc0;
  const uint32_t c0 = read(env, reg::cnt_err(reg::kStateParity));
  if (!arm(env, reg::kInjState, 1, 3, 3)) return;
  env.do_load(0, l);
  if (!injected(env)) return;
  env.run(200);
  env.wait_idle();
  const uint32_t c1 = read(env, reg::cnt_err(reg::kStateParity));
  EXPECT(env, c1 == c0 + 1, "CNT_ERR_STATE_PARITY rose by %u, 1 expected", c1 - c0);

  env.do_tx(1, OP_TXBEGIN);
  env.do_load(1, kBase + 0x1000c0);
  snoop_and_wait(env, SNP_INV, l);
  env.run(20);
  OpP stat = env.do_tx(1, OP_TXSTAT);
  printf("review_state_upset_idle_reader: TXSTAT status %d cause %d address 0x%llx\n", stat->tx_rsp.status,
         stat->tx_rsp.cause, (unsigned long long)stat->tx_rsp.conflict_addr);
  EXPECT(env, stat->tx_rsp.status == TX_OK,
         "a transaction begun after the state-word error was aborted by a SNP_INV of L (cause %d), a line it "
         "never read",
         stat->tx_rsp.cause);
  env.do_tx(1, OP_TXEND);
  env.wait_idle();
}

// =============================================================================
// Snoop plan and answer
// =============================================================================
// Four snoops in consecutive cycles on three lines of one set, so that each
// is planned while the one before it answers: SNP_SHARED of a dirty line X,
// SNP_INV of a write-set line Y of thread 0, SNP_INV of X again, and
// SNP_SHARED of a line Z in the read set of thread 1. The TXEND of thread 0
// is presented at offsets around the snoops. Thread 1 never conflicts, X
// reaches the home node with its dirty data, and Y holds the committed data
// when TXEND returned OK and the old data when it returned ABORTED.
STV_TEST(review_snoop_train_one_set) {
  bring_up(env);
  int committed = 0, aborted = 0;
  for (int round = 0; round < 24 && !Log::get().stopped(); ++round) {
    const uint64_t x = kBase + 0x40 * uint64_t(round + 8);
    const uint64_t y = x + kWayStride;
    const uint64_t z = x + 2 * kWayStride;
    const int offset = round - 8;
    const uint64_t x_data = 0x7100 + uint64_t(round), y_old = 0x7200 + uint64_t(round);
    const uint64_t y_new = 0x7300 + uint64_t(round);
    env.do_store(1, x, x_data);
    env.do_store(1, y, y_old);
    env.do_load(1, z);
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    env.do_tx(0, OP_TXBEGIN);
    env.do_tx(1, OP_TXBEGIN);
    env.do_store(0, y, y_new);
    env.do_load(1, z);
    env.do_tx(0, OP_TXSTAT);
    OpP end;
    if (offset < 0) {
      end = nullptr;
    } else {
      end = env.core.txop(0, OP_TXEND);
      env.run(uint64_t(offset));
    }
    env.home.send_snoop_to_l1(SNP_SHARED, line_of(x), env.cycle());
    env.run(1);
    env.home.send_snoop_to_l1(SNP_INV, line_of(y), env.cycle());
    env.run(1);
    env.home.send_snoop_to_l1(SNP_INV, line_of(x), env.cycle());
    env.run(1);
    env.home.send_snoop_to_l1(SNP_SHARED, line_of(z), env.cycle());
    if (offset < 0) {
      env.run(uint64_t(-offset));
      end = env.core.txop(0, OP_TXEND);
    }
    env.wait(end);
    OpP end1 = env.do_tx(1, OP_TXEND);
    env.wait_idle();
    const bool ok = end->tx_rsp.status == TX_OK;
    (ok ? committed : aborted)++;
    EXPECT(env, end1->tx_rsp.status == TX_OK, "round %d: thread 1, which only read Z, ended with status %d cause %d",
           round, end1->tx_rsp.status, end1->tx_rsp.cause);
    EXPECT(env, ok || end->tx_rsp.cause == CAUSE_CONFLICT_EXT, "round %d: TXEND of thread 0 aborted with cause %d",
           round, end->tx_rsp.cause);
    const uint64_t mx = env.home.memory(line_of(x)).word[0];
    const uint64_t my = env.home.memory(line_of(y)).word[0];
    EXPECT(env, mx == x_data, "round %d: home holds 0x%llx for X, 0x%llx expected", round, (unsigned long long)mx,
           (unsigned long long)x_data);
    EXPECT(env, my == (ok ? y_new : y_old), "round %d (offset %d): TXEND %s, home holds 0x%llx for Y, 0x%llx expected",
           round, offset, ok ? "OK" : "ABORTED", (unsigned long long)my, (unsigned long long)(ok ? y_new : y_old));
    OpP check = env.do_load(1, y);
    EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == (ok ? y_new : y_old),
           "round %d: load of Y returned %s 0x%llx", round, status_name(check->ld_rsp.status),
           (unsigned long long)check->ld_rsp.data);
  }
  printf("review_snoop_train_one_set: %d committed, %d aborted\n", committed, aborted);
}

// Thread 0 holds W on every way of set A, and thread 1 holds a dirty line in
// every way of set B. A store of thread 0 to a ninth line of A and a load of
// thread 1 to a ninth line of B run two installs at once, one moving a W
// victim to the victim buffer and one writing a dirty victim back. An
// SNP_INV of each of the eight W lines of A, sent 0 to 47 cycles after the
// misses and answered before TXEND, must abort thread 0 with CONFLICT_EXT
// (the meeting of a W-line eviction with an incoming invalidate, section 8).
STV_TEST(review_two_installs_w_victim_snoop) {
  bring_up(env);
  int lost = 0, rounds = 0;
  for (int round = 0; round < 48 && !Log::get().stopped(); ++round) {
    const uint64_t a = kBase + 0x40 * uint64_t(2 * round + 16);
    const uint64_t b = a + 0x40;
    for (int way = 0; way < kSetWays; ++way) {
      env.do_store(1, b + kWayStride * uint64_t(way), 0x9000 + uint64_t(way));
    }
    env.do_tx(0, OP_TXBEGIN);
    for (int way = 0; way < kSetWays; ++way) {
      env.do_store(0, a + kWayStride * uint64_t(way), 0x8000 + uint64_t(way));
    }
    env.do_tx(0, OP_TXSTAT);
    env.wait_idle();
    OpP st = env.core.store(0, a + kWayStride * kSetWays, 0x8888);
    OpP ld = env.core.load(1, b + kWayStride * kSetWays);
    env.run(uint64_t(round));
    const uint64_t snooped = a + kWayStride * uint64_t(round % kSetWays);
    snoop_and_wait(env, SNP_INV, snooped);
    env.wait(st, 4000);
    env.wait(ld, 4000);
    OpP end = env.do_tx(0, OP_TXEND);
    env.wait_idle();
    ++rounds;
    if (end->tx_rsp.status != TX_ABORTED || end->tx_rsp.cause != CAUSE_CONFLICT_EXT) {
      ++lost;
      printf("review_two_installs_w_victim_snoop: round %d, SNP_INV of 0x%llx, TXEND status %d cause %d\n", round,
             (unsigned long long)snooped, end->tx_rsp.status, end->tx_rsp.cause);
    }
  }
  printf("review_two_installs_w_victim_snoop: %d of %d answered snoops left the transaction alive\n", lost, rounds);
  EXPECT(env, lost == 0, "%d SNP_INV of a write-set line did not abort the transaction", lost);
}
