// =============================================================================
// ue_invalidate_race.cpp : uncorrectable-error invalidation against a store
// =============================================================================
#include <cstdio>
#include <string>

#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kLineA = 0x802d4000ull;
constexpr uint64_t kLineB = 0x802d8000ull;
constexpr uint64_t kSweepBase = 0x802e0000ull;
constexpr uint64_t kOtherLine = 0x802dc000ull;
constexpr uint64_t kTrackedLine = 0x802da000ull;
constexpr int kFlip0 = 14;
constexpr int kFlip1 = 41;
constexpr int kLatencyA = 21;
constexpr int kLatencyB = 36;
constexpr uint64_t kLead = 6;
constexpr uint64_t kStatBound = 2000;
constexpr uint64_t kRaceBound = 4000;
constexpr int kSweepFirst = -4;
constexpr int kSweepLast = 8;

// Load of thread 1 on port 0, store of thread 0 `offset` cycles later, then
// thread 0's TXSTAT in the cycle after its store
struct Race {
  OpP load;
  OpP store;
  OpP stat;
  uint64_t start = 0;
};

void quiet_setup(Env& env, int latency) {
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  env.ref.provoked.ecc = true;
  env.home.config().latency_min = latency;
  env.home.config().latency_max = latency;
  env.home.config().beat_swap = 0.0;
}

Race launch(Env& env, uint64_t load_addr, uint64_t store_addr, uint64_t value, int offset) {
  Race r;
  r.start = env.cycle() + kLead + uint64_t(offset < 0 ? -offset : 0);
  r.load = env.core.load(1, load_addr, SIZE_8, 0);
  r.load->not_before = r.start;
  r.store = env.core.store(0, store_addr, value);
  r.store->not_before = uint64_t(int64_t(r.start) + offset);
  r.stat = env.core.txop(0, OP_TXSTAT);
  r.stat->not_before = r.store->not_before + 1;
  return r;
}

// Port events of the race, relative to the load's acceptance
void print_timeline(const char* test, const PortWatch& watch, const Race& r, uint64_t line_addr) {
  const uint64_t line = line_of(line_addr);
  const uint64_t t0 = r.load->first_accept;
  auto at = [&](uint64_t c) { return c ? (long long)(int64_t(c) - int64_t(t0)) : -1ll; };
  const uint64_t unique = watch.first(REQ_RD_UNIQUE, line, r.start);
  const uint64_t shared = watch.first(REQ_RD_SHARED, line, r.start);
  const uint64_t first_read = unique && (!shared || unique < shared) ? unique : shared;
  const uint64_t ack = watch.first(REQ_COMP_ACK, line, r.start);
  printf("%s: load and store accepted in cycle %llu and %llu, %s at +%lld, last RDAT beat at +%lld, "
         "COMP_ACK at +%lld\n",
         test, (unsigned long long)t0, (unsigned long long)r.store->accept_cycle,
         first_read == unique ? "RD_UNIQUE" : "RD_SHARED", at(first_read), at(watch.granted(line, r.start)), at(ack));
  printf("%s: load %s at +%lld after %d replays, TXSTAT answered at +%lld, %d reads of the line\n", test,
         status_name(r.load->ld_rsp.status), at(r.load->done_cycle), r.load->replays, at(r.stat->done_cycle),
         watch.reads(line, r.start));
}

// Takes the line home with SNP_INV. The words in `poisoned` must arrive
// poisoned and every other word must match the serial image.
void expect_image(Env& env, uint64_t line_addr, uint8_t poisoned, const char* what) {
  env.wait_idle();
  env.home.send_snoop_to_l1(SNP_INV, line_of(line_addr), env.cycle());
  env.wait_idle();
  const LineData& held = env.home.memory(line_of(line_addr));
  for (int w = 0; w < kLineWords; ++w) {
    const uint64_t waddr = line_addr + 8 * uint64_t(w);
    const bool want_poison = (poisoned >> w) & 1;
    const bool got_poison = (held.poison >> w) & 1;
    if (want_poison) {
      EXPECT(env, got_poison, "%s: word %d of line 0x%llx reached memory as 0x%llx without poison", what, w,
             (unsigned long long)line_addr, (unsigned long long)held.word[w]);
      continue;
    }
    const uint64_t want = env.serial.committed(waddr);
    EXPECT(env, !got_poison && held.word[w] == want,
           "%s: memory word %d of line 0x%llx holds 0x%llx%s, the serial image 0x%llx", what, w,
           (unsigned long long)line_addr, (unsigned long long)held.word[w], got_poison ? " poisoned" : "",
           (unsigned long long)want);
  }
}

// =============================================================================
// Store performed between the load's lookup and its decision
// =============================================================================
void store_then_decision(Env& env, const char* test, uint64_t store_addr) {
  quiet_setup(env, kLatencyA);
  PortWatch watch(env);
  const uint64_t load_addr = kLineA;
  const uint64_t value = 0x5a0d000000000000ull | (store_addr & 0xffff);
  const bool same_word = word_addr(store_addr) == word_addr(load_addr);
  const uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));

  // Two data bits of word 0, taken by the install
  if (!arm(env, reg::kInjData, 3, kFlip0, kFlip1)) return;
  Race r = launch(env, load_addr, store_addr, value, 0);
  env.run_until([&] { return r.load->done && r.stat->done; }, kRaceBound, "the load and thread 0's TXSTAT");
  if (!r.load->done || !r.stat->done) return;
  print_timeline(test, watch, r, load_addr);
  if (!injected(env)) return;

  EXPECT(env, r.store->accept_cycle == r.load->first_accept,
         "the store was accepted in cycle %llu, the load in cycle %llu", (unsigned long long)r.store->accept_cycle,
         (unsigned long long)r.load->first_accept);
  EXPECT(env, r.stat->tx_rsp.status == TX_OK && r.stat->tx_rsp.depth == 0,
         "thread 0's TXSTAT returned status %d depth %d", r.stat->tx_rsp.status, r.stat->tx_rsp.depth);
  EXPECT(env, r.load->ld_rsp.status == LD_POISON,
         "the load of the word in error returned %s 0x%llx after %d replays, LD_POISON expected, because the "
         "store of 0x%llx to 0x%llx had made the line dirty",
         status_name(r.load->ld_rsp.status), (unsigned long long)r.load->ld_rsp.data, r.load->replays,
         (unsigned long long)value, (unsigned long long)store_addr);
  if (Log::get().stopped()) return;

  // No refetch of a dirty line
  const uint64_t line = line_of(load_addr);
  auto first_read = [&](uint64_t from) {
    const uint64_t shared = watch.first(REQ_RD_SHARED, line, from);
    const uint64_t unique = watch.first(REQ_RD_UNIQUE, line, from);
    return shared && (!unique || shared < unique) ? shared : unique;
  };
  EXPECT(env, watch.reads(line, r.start) == 1,
         "the line was requested again in cycle %llu after the store was performed on it",
         (unsigned long long)first_read(first_read(r.start) + 1));
  const uint32_t ue1 = read(env, reg::cnt_err(reg::kDataUe));
  const uint64_t logged = err_addr(env);
  EXPECT(env, ue1 == ue0 + 1, "CNT_ERR_DATA_UE rose by %u, 1 expected", ue1 - ue0);
  EXPECT(env, logged == load_addr, "the error log holds 0x%llx, the word in error is 0x%llx",
         (unsigned long long)logged, (unsigned long long)load_addr);

  // The store is kept, word 0 stays poisoned unless the store replaced it
  settle(env);
  OpP stored = env.do_load(1, store_addr);
  const uint64_t want = env.serial.committed(word_addr(store_addr));
  EXPECT(env, want == value, "the serial image holds 0x%llx for the store's word, the store wrote 0x%llx",
         (unsigned long long)want, (unsigned long long)value);
  EXPECT(env, stored->ld_rsp.status == LD_OK && stored->ld_rsp.data == value,
         "a later load of the stored word 0x%llx returned %s 0x%llx, the store wrote 0x%llx",
         (unsigned long long)store_addr, status_name(stored->ld_rsp.status), (unsigned long long)stored->ld_rsp.data,
         (unsigned long long)value);
  if (!same_word) {
    OpP poisoned = env.do_load(1, load_addr);
    EXPECT(env, poisoned->ld_rsp.status == LD_POISON, "a later load of word 0 returned %s 0x%llx, LD_POISON expected",
           status_name(poisoned->ld_rsp.status), (unsigned long long)poisoned->ld_rsp.data);
  }
  expect_image(env, load_addr, same_word ? 0 : 1, test);
}

}  // namespace

// Thread 1 loads word 0 of a cold line on port 0 while thread 0 stores a full
// word to the line in the same cycle, and thread 0 presents TXSTAT in the
// next cycle. The install writes word 0 with two flipped data bits (positions
// 14 and 41). The store is performed on the new line before the load's
// correction stage finds the uncorrectable word, so the line is dirty by
// then: the word must be poisoned in place and the line kept, the load
// returns LD_POISON, TXSTAT is answered, and the store reaches memory when
// the line is snooped out (section 9.2).
STV_TEST(ue_invalidate_after_store) { store_then_decision(env, "ue_invalidate_after_store", kLineA); }

// The same with the store to word 1: a later load of word 1 returns the
// stored value, word 0 loads LD_POISON and leaves the L1 poisoned.
STV_TEST(ue_invalidate_after_store_other_word) {
  store_then_decision(env, "ue_invalidate_after_store_other_word", kLineA + 8);
}

// The same with thread 0 in a transaction, so its store to word 1 sets W
// before the load's decision. The line is then in a write set with an
// uncorrectable word: thread 0 must abort with ECC at the line, the abort
// drops the line, and the load returns the word from memory. Memory ends
// with the pre-transaction image.
STV_TEST(ue_invalidate_after_tracked_store) {
  const char* test = "ue_invalidate_after_tracked_store";
  quiet_setup(env, kLatencyA);
  PortWatch watch(env);
  const uint64_t value = 0x5a0f000000000000ull;

  env.do_tx(0, OP_TXBEGIN);
  if (!arm(env, reg::kInjData, 3, kFlip0, kFlip1)) return;
  Race r = launch(env, kTrackedLine, kTrackedLine + 8, value, 0);
  env.run_until([&] { return r.load->done && r.stat->done; }, kRaceBound, "the load and thread 0's TXSTAT");
  if (!r.load->done || !r.stat->done) return;
  print_timeline(test, watch, r, kTrackedLine);
  if (!injected(env)) return;

  env.run_until([&] { return env.ref.thread(0).doomed; }, kStatBound, "the ECC abort of thread 0");
  if (Log::get().stopped()) return;
  OpP closer = env.do_tx(0, OP_TXABORT);
  EXPECT(env, closer->tx_rsp.status == TX_ABORTED && closer->tx_rsp.cause == CAUSE_ECC &&
                  closer->tx_rsp.conflict_valid && closer->tx_rsp.conflict_addr == kTrackedLine,
         "thread 0's TXABORT returned status %d cause %s at 0x%llx, ECC at 0x%llx expected", closer->tx_rsp.status,
         cause_name(closer->tx_rsp.cause), (unsigned long long)closer->tx_rsp.conflict_addr,
         (unsigned long long)kTrackedLine);
  EXPECT(env, r.load->ld_rsp.status == LD_OK, "the load of the word in error returned %s after %d replays",
         status_name(r.load->ld_rsp.status), r.load->replays);
  settle(env);
  expect_image(env, kTrackedLine, 0, test);
}

// =============================================================================
// The same swept over the store's acceptance
// =============================================================================
// As ue_invalidate_after_store on a new cold line per round, with the store
// accepted from 4 cycles before to 8 cycles after the load. Whichever way the
// load is answered, TXSTAT must be answered, a later load of the word must
// return the store's value, and the line must reach memory as the serial
// image holds it, with no word poisoned.
STV_TEST(ue_invalidate_after_store_sweep) {
  quiet_setup(env, kLatencyA);
  PortWatch watch(env);
  std::string trace;
  int round = 0;
  for (int offset = kSweepFirst; offset <= kSweepLast && !Log::get().stopped(); ++offset, ++round) {
    const uint64_t line_addr = kSweepBase + 4 * kLineBytes * uint64_t(round);
    const uint64_t value = 0x5a0e000000000000ull | (uint64_t(round) << 8);
    char what[96];
    snprintf(what, sizeof what, "store %d cycles after the load", offset);

    if (!arm(env, reg::kInjData, 3, kFlip0, kFlip1)) return;
    Race r = launch(env, line_addr, line_addr, value, offset);
    env.run_until([&] { return r.load->done && r.stat->done; }, kRaceBound, "the load and thread 0's TXSTAT");
    if (!r.load->done || !r.stat->done) return;
    if (!injected(env)) return;
    if (env.opt.verbose) print_timeline("ue_invalidate_after_store_sweep", watch, r, line_addr);

    const int status = r.load->ld_rsp.status;
    const int reads = watch.reads(line_of(line_addr), r.start);
    trace += " " + std::to_string(offset) + ":" + (status == LD_POISON ? "P" : status == LD_OK ? "K" : "?") +
             std::to_string(reads);
    EXPECT(env, status == LD_POISON || status == LD_OK, "%s: the load returned %s", what, status_name(status));
    EXPECT(env, r.stat->tx_rsp.status == TX_OK, "%s: thread 0's TXSTAT returned status %d", what,
           r.stat->tx_rsp.status);

    settle(env);
    OpP check = env.do_load(1, line_addr);
    EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == value,
           "%s: a later load of the word returned %s 0x%llx, the store wrote 0x%llx", what,
           status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data, (unsigned long long)value);
    expect_image(env, line_addr, 0, what);
  }
  printf("ue_invalidate_after_store_sweep: store offset:load outcome (P poison, K ok) and reads of the line\n");
  printf(" %s\n", trace.c_str());
}

// =============================================================================
// Sibling abort and read-line invalidation in consecutive cycles
// =============================================================================
// Thread 1 is in a transaction and loads word 0 of a cold line, tracked, on
// port 0, while thread 0 stores to word 1 of the line in the same cycle and
// presents TXSTAT in the next. The install sets thread 1's R and writes word
// 0 with two flipped bits. Thread 0's store meets the R bit and aborts thread
// 1 with CONFLICT_SIB in the cycle before the load's correction stage
// invalidates the clean line. The store must then be performed and TXSTAT
// answered within 2,000 cycles. The line's insert into thread 1's signature
// belongs to the aborted transaction and must be dropped, so a store of
// thread 0 to the line must not abort thread 1's next transaction, which
// reads only another line (sections 4.6, 5.3 and 5.4).
STV_TEST(ue_invalidate_doomed_signature) {
  quiet_setup(env, kLatencyB);
  PortWatch watch(env);
  const uint64_t value = 0x5b0d000000000000ull;
  const uint64_t later = 0x5b0e000000000000ull;

  env.do_tx(1, OP_TXBEGIN);
  if (!arm(env, reg::kInjData, 3, kFlip0, kFlip1)) return;
  Race r = launch(env, kLineB, kLineB + 8, value, 0);
  env.run_until([&] { return r.stat->done; }, kLead + 1 + kStatBound, "thread 0's TXSTAT behind its store to the invalidated line");
  env.run_until([&] { return r.load->done; }, kRaceBound, "thread 1's tracked load");
  if (Log::get().stopped()) return;
  print_timeline("ue_invalidate_doomed_signature", watch, r, kLineB);
  if (!injected(env)) return;

  EXPECT(env, r.load->ld_rsp.status == LD_ABORTED, "thread 1's tracked load returned %s, LD_ABORTED expected",
         status_name(r.load->ld_rsp.status));
  OpP closer = env.do_tx(1, OP_TXABORT);
  EXPECT(env, closer->tx_rsp.status == TX_ABORTED && closer->tx_rsp.cause == CAUSE_CONFLICT_SIB &&
                  closer->tx_rsp.conflict_valid && closer->tx_rsp.conflict_addr == kLineB,
         "thread 1's TXABORT returned status %d cause %s at 0x%llx, CONFLICT_SIB at 0x%llx expected",
         closer->tx_rsp.status, cause_name(closer->tx_rsp.cause), (unsigned long long)closer->tx_rsp.conflict_addr,
         (unsigned long long)kLineB);
  OpP stored = env.do_load(1, kLineB + 8);
  EXPECT(env, stored->ld_rsp.status == LD_OK && stored->ld_rsp.data == value,
         "a later load of the stored word returned %s 0x%llx, the store wrote 0x%llx",
         status_name(stored->ld_rsp.status), (unsigned long long)stored->ld_rsp.data, (unsigned long long)value);
  settle(env);
  if (Log::get().stopped()) return;

  // Thread 1's next transaction never touches the line
  const uint32_t hits0 = read(env, reg::kCntSigHit1);
  env.do_tx(1, OP_TXBEGIN);
  OpP other = env.do_load(1, kOtherLine);
  EXPECT(env, other->ld_rsp.status == LD_OK, "thread 1's tracked load of 0x%llx returned %s",
         (unsigned long long)kOtherLine, status_name(other->ld_rsp.status));
  env.core.store(0, kLineB, later);
  OpP stat = env.core.txop(0, OP_TXSTAT);
  env.run_until([&] { return stat->done; }, kStatBound, "thread 0's TXSTAT behind its second store to the line");
  EXPECT(env, stat->tx_rsp.status == TX_OK, "thread 0's TXSTAT behind its second store returned status %d",
         stat->tx_rsp.status);
  env.run(20);
  EXPECT(env, !env.ref.thread(1).doomed,
         "thread 1's transaction, which read only 0x%llx, aborted with %s after thread 0's store to 0x%llx",
         (unsigned long long)kOtherLine, cause_name(env.ref.thread(1).cause), (unsigned long long)kLineB);
  OpP end = env.do_tx(1, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "thread 1's TXEND returned status %d cause %s at 0x%llx",
         end->tx_rsp.status, cause_name(end->tx_rsp.cause), (unsigned long long)end->tx_rsp.conflict_addr);
  const uint32_t hits1 = read(env, reg::kCntSigHit1);
  EXPECT(env, hits1 == hits0, "CNT_SIG_HIT1 rose by %u in a transaction that no conflict reached", hits1 - hits0);
  expect_image(env, kLineB, 0, "ue_invalidate_doomed_signature");
}
