// =============================================================================
// retime_txs.cpp : snoops of a read-set line as it is evicted
// =============================================================================
#include <cstdio>
#include <string>

#include "case_tools.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kSnoopBase = 0x80fa0000ull;
constexpr uint64_t kSetStride = uint64_t(kSets) * kLineBytes;
constexpr int kLatency = 24;
constexpr int kFirst = -24;
constexpr int kLast = 8;

void fence(Env& env) {
  for (int t = 0; t < 2; ++t) {
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();
}

uint64_t way_line(int set, int index) {
  return kSnoopBase + kLineBytes * uint64_t(set) + kSetStride * uint64_t(index);
}

}  // namespace

// The eight lines of a set are made dirty, then thread 0's transaction
// loads each of them, so every way holds R0. A ninth tracked load of the
// set evicts one of them, whose writeback names it, and the eviction moves
// R0 of that line into thread 0's signature. The first round finds the
// evicted line and the cycle of its writeback. In each later round, on a new set, the
// home node snoops that line with SNP_INV in a swept cycle from the ninth
// load's acceptance, so that the snoop's lookup meets the line before its
// invalidation, in the invalidation cycle, while the signature insert is on
// its way and after it. The line is in the read set wherever it is, so
// every round must end with TXEND ABORTED and cause CONFLICT_EXT.
STV_TEST(retime_snoop_insert_gap) {
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.home.config().beat_swap = 0.0;

  uint64_t victim_line = 0;
  uint64_t victim_cycle = 0;
  auto previous = env.home.on_l1_request;
  env.home.on_l1_request = [&, previous](uint64_t cycle, const FabReq& req) {
    if (previous) previous(cycle, req);
    if ((req.op == REQ_WB_FULL || req.op == REQ_WB_KEEP_SHARED) && req.resend == 0 && !victim_cycle) {
      victim_line = req.line;
      victim_cycle = cycle;
    }
  };

  std::string trace;
  int victim_index = -1;
  int64_t wb_delay = 0;
  int wrong_victim = 0;
  int aborted = 0;
  for (int round = 0; round <= kLast - kFirst + 1 && !Log::get().stopped(); ++round) {
    const bool sweep = round > 0;
    const int offset = kFirst + round - 1;
    const uint32_t sig_hits = read(env, reg::kCntSigHit0);
    for (int i = 0; i < kWays; ++i) env.do_store(1, way_line(round, i), 0x9100 + uint64_t(round) * 16 + i);
    fence(env);

    // The read set fills the set
    env.do_tx(0, OP_TXBEGIN);
    for (int i = 0; i < kWays; ++i) env.do_load(0, way_line(round, i));
    victim_line = 0;
    victim_cycle = 0;
    uint64_t snoop_at = 0;
    bool snooped = false;
    OpP evict = env.core.load(0, way_line(round, kWays));
    env.per_cycle = [&](uint64_t cycle) {
      if (!sweep || snooped || !evict->accepted) return;
      if (!snoop_at) snoop_at = uint64_t(int64_t(evict->accept_cycle) + wb_delay + offset);
      if (cycle >= snoop_at) {
        env.home.send_snoop_to_l1(SNP_INV, line_of(way_line(round, victim_index)), cycle);
        snooped = true;
      }
    };
    env.run_until([&] { return evict->done && (!sweep || snooped); }, 4000, "the ninth load and the snoop");
    env.wait_idle();
    env.per_cycle = nullptr;
    OpP end = env.do_tx(0, OP_TXEND);
    env.wait_idle();

    if (!sweep) {
      for (int i = 0; i < kWays; ++i)
        if (victim_cycle && line_of(way_line(round, i)) == victim_line) victim_index = i;
      EXPECT(env, victim_index >= 0, "the ninth load of the set evicted no line of the read set with a writeback");
      if (victim_index < 0) return;
      wb_delay = int64_t(victim_cycle) - int64_t(evict->accept_cycle);
      printf("retime_snoop_insert_gap: way line %d evicted, writeback %lld cycles after the ninth load\n",
             victim_index, (long long)wb_delay);
      EXPECT(env, end->tx_rsp.status == TX_OK, "with no snoop the read set did not commit: %d cause %s",
             end->tx_rsp.status, cause_name(end->tx_rsp.cause));
      continue;
    }
    const bool same_victim = victim_cycle && victim_line == line_of(way_line(round, victim_index));
    wrong_victim += !same_victim;
    const bool ok = end->tx_rsp.status == TX_ABORTED && end->tx_rsp.cause == CAUSE_CONFLICT_EXT;
    const bool in_signature = read(env, reg::kCntSigHit0) != sig_hits;
    aborted += ok;
    trace += " " + std::to_string(int64_t(snoop_at) - int64_t(evict->accept_cycle) - wb_delay) +
             (in_signature ? "s" : "") + (same_victim ? "" : "o") + (ok ? "" : "!");
    if (env.opt.verbose || !ok)
      printf("retime_snoop_insert_gap: snoop %lld cycles from the ninth load (writeback at %lld): TXEND %d cause %s\n",
             (long long)(int64_t(snoop_at) - int64_t(evict->accept_cycle)),
             victim_cycle ? (long long)(int64_t(victim_cycle) - int64_t(evict->accept_cycle)) : -1LL,
             end->tx_rsp.status, cause_name(end->tx_rsp.cause));
    EXPECT(env, ok,
           "SNP_INV of a read-set line sent %lld cycles after the load that evicts it: TXEND returned %d cause %s",
           (long long)(int64_t(snoop_at) - int64_t(evict->accept_cycle)), end->tx_rsp.status,
           cause_name(end->tx_rsp.cause));
  }
  env.home.on_l1_request = previous;
  printf("retime_snoop_insert_gap: snoop send minus writeback per round (s found in the signature, o another "
         "victim, ! no abort)\n %s\n",
         trace.c_str());
  printf("retime_snoop_insert_gap: %d of %d rounds aborted, %d rounds evicted no line or another line\n",
         aborted, kLast - kFirst + 1, wrong_victim);
}

// =============================================================================
// Tracked store in the cycles around a victim choice
// =============================================================================
// Thread 1 loads the eight lines of a set, and a ninth load of the set by
// thread 1 needs a victim. The first round finds the line it evicts by
// probing each way afterwards. In each later round, on a new set, thread 0
// stores inside its transaction to the line that the first round evicted,
// accepted a swept number of cycles from the ninth load, so that its W bit
// is set in the cycle of the victim choice, in the cycle before it and in
// the cycles after. A line with W set leaves only through the victim
// buffer, so the transaction must commit and every later load of the line
// must return the stored value.
STV_TEST(retime_victim_after_w_set) {
  constexpr int kStoreFirst = 0;
  constexpr int kStoreLast = 44;
  constexpr int kSetBase = 64;
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.home.config().beat_swap = 0.0;

  int victim_index = -1;
  int committed = 0;
  int rounds = 0;
  for (int round = 0; round <= kStoreLast - kStoreFirst + 1 && !Log::get().stopped(); ++round) {
    const bool sweep = round > 0;
    const int set = kSetBase + round % 64;
    const int offset = kStoreFirst + round - 1;
    const uint64_t salt = uint64_t(round) << 8;
    for (int i = 0; i < kWays; ++i) env.do_load(1, way_line(set, i) + 8 * uint64_t(round % 8));
    env.wait_idle();

    env.do_tx(0, OP_TXBEGIN);
    OpP fill = env.core.load(1, way_line(set, kWays + round / 64));
    OpP store;
    if (sweep) {
      env.run_until([&] { return fill->accepted; }, 200, "the ninth load");
      store = env.core.store(0, way_line(set, victim_index), 0x5500000000000000ull | salt);
      store->not_before = fill->accept_cycle + uint64_t(offset);
    }
    env.run_until([&] { return fill->done && (!store || store->done); }, 4000, "the ninth load and the store");
    env.wait_idle();
    OpP end = env.do_tx(0, OP_TXEND);
    env.wait_idle();

    if (!sweep) {
      for (int i = 0; i < kWays && victim_index < 0; ++i) {
        OpP probe = env.do_load(1, way_line(set, i));
        if (probe->done_cycle - probe->accept_cycle > 3) victim_index = i;
      }
      EXPECT(env, victim_index >= 0, "the ninth load evicted none of the eight lines");
      if (victim_index < 0) return;
      printf("retime_victim_after_w_set: way line %d evicted\n", victim_index);
      continue;
    }
    ++rounds;
    committed += end->tx_rsp.status == TX_OK;
    EXPECT(env, end->tx_rsp.status == TX_OK, "store %d cycles after the ninth load: TXEND returned %d cause %s",
           offset, end->tx_rsp.status, cause_name(end->tx_rsp.cause));
    OpP check = env.do_load(1, way_line(set, victim_index));
    EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == (0x5500000000000000ull | salt),
           "store %d cycles after the ninth load: the line then loaded %s 0x%llx", offset,
           status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data);
  }
  printf("retime_victim_after_w_set: %d of %d rounds committed\n", committed, rounds);
}
