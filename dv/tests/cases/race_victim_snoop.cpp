// =============================================================================
// race_victim_snoop.cpp : snoops swept across W-line evictions and swap-backs
// =============================================================================
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80600000ull;
constexpr int kSetsUsed = 64;

struct Round {
  int index = 0;
  int offset = 0;
  int snoop = SNP_INV;
  bool sibling = false;  // the access that evicts is the sibling's untracked load
  bool store = false;    // the swap-back access is a store
  int target = 0;        // way line snooped
  int reset_after = 0;
  uint64_t base = 0;
  uint64_t way(int i) const { return base + kWayStride * uint64_t(i); }
  uint64_t value(int i) const { return 0x0e0e000000000000ull | (uint64_t(index) << 8) | uint64_t(i); }
};

uint64_t round_base(int index) {
  return kBase + kLineBytes * uint64_t(index % kSetsUsed) +
         kWayStride * uint64_t(2 * kWays) * uint64_t(index / kSetsUsed);
}

// Thread 0 writes every way of the set in a transaction
void fill_set(Env& env, const Round& r) {
  settle(env);
  env.do_tx(0, OP_TXBEGIN);
  for (int i = 0; i < kWays; ++i) env.do_store(0, r.way(i), r.value(i));
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
}

void reset_block(Env& env, int after) {
  env.run(uint64_t(after));
  pulse_reset(env);
}

// The abort that every round must see, then the image of the set
void finish(Env& env, const Round& r, const char* what, bool reset, Tally& tally, int measured) {
  const uint64_t snooped = r.way(r.target);
  if (reset) {
    tally.add(measured, "reset");
    env.wait_idle();
    expect_clean_threads(env, what);
  } else {
    env.run_until([&] { return env.ref.thread(0).doomed; }, 2000, "the abort of the writer");
    OpP end = env.do_tx(0, OP_TXEND);
    const TxRsp& rsp = end->tx_rsp;
    tally.add(measured, rsp.status == TX_ABORTED ? "aborted" : "committed");
    EXPECT(env, rsp.status == TX_ABORTED && rsp.depth == 0 && rsp.cause == CAUSE_CONFLICT_EXT &&
                    rsp.conflict_valid && rsp.conflict_addr == snooped,
           "%s: TXEND returned %d depth %d cause %s conflict %d at 0x%llx, CONFLICT_EXT at 0x%llx expected", what,
           rsp.status, rsp.depth, cause_name(rsp.cause), int(rsp.conflict_valid),
           (unsigned long long)rsp.conflict_addr, (unsigned long long)snooped);
  }
  std::vector<uint64_t> lines;
  for (int i = 0; i <= kWays; ++i) lines.push_back(r.way(i));
  memory_matches(env, lines, 1, what);
  env.do_load(1, r.way(r.target));
  env.do_load(1, r.way(kWays));
}

// A ninth line of the set is filled, which moves a W line (the least
// recently used, way line 0) to the victim buffer. The fill's beats are
// released at the base cycle and the snoop of way line 0 follows `offset`
// cycles later.
void eviction_round(Env& env, PortWatch& watch, FillHold& hold, const Round& r, Tally& tally) {
  char what[160];
  fill_set(env, r);
  hold.arm(r.way(kWays));
  OpP access = r.sibling ? env.core.load(1, r.way(kWays)) : env.core.store(0, r.way(kWays), r.value(kWays));
  if (!hold.wait_held()) return;
  uint64_t released = 0, snooped = 0;
  place(
      env, r.offset,
      [&] {
        released = env.cycle();
        hold.release();
      },
      [&] {
        snooped = env.cycle();
        env.home.send_snoop_to_l1(r.snoop, line_of(r.way(r.target)), env.cycle());
      });
  env.run(1);
  const PortWatch::Snoop& s = watch.snoop(line_of(r.way(r.target)));
  const int measured = int(long(snooped) - long(released));
  snprintf(what, sizeof what, "round %d (%s of way line %d %d cycles after the fill of a ninth line by %s%s)",
           r.index, r.snoop == SNP_INV ? "SNP_INV" : "SNP_SHARED", r.target, measured,
           r.sibling ? "a sibling load" : "a tracked store", r.reset_after ? ", then reset" : "");
  if (r.reset_after) {
    reset_block(env, r.reset_after - 1);
  } else {
    env.wait(access, 4000);
    EXPECT(env, s.sent == snooped, "%s: the snoop reached the port in cycle %llu", what, (unsigned long long)s.sent);
    if (r.sibling)
      EXPECT(env, access->ld_rsp.status == LD_OK, "%s: the sibling's load returned %s", what,
             status_name(access->ld_rsp.status));
  }
  finish(env, r, what, r.reset_after != 0, tally, measured);
}

// Way line 0 has moved to the victim buffer. Thread 0's access to it at the
// base cycle moves it back and evicts way line 1, and the snoop of way line
// 0 or 1 follows `offset` cycles later.
void swap_back_round(Env& env, const Round& r, Tally& tally, int& swaps) {
  char what[160];
  fill_set(env, r);
  env.do_store(0, r.way(kWays), r.value(kWays));
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
  OpP access;
  uint64_t snooped = 0;
  place(
      env, r.offset,
      [&] {
        access = r.store ? env.core.store(0, r.way(0) + 8, r.value(16)) : env.core.load(0, r.way(0));
      },
      [&] {
        snooped = env.cycle();
        env.home.send_snoop_to_l1(r.snoop, line_of(r.way(r.target)), env.cycle());
      });
  if (!r.reset_after) env.wait(access, 4000);
  const int measured = access->accepted ? int(long(snooped) - long(access->first_accept)) : r.offset;
  snprintf(what, sizeof what, "round %d (%s of way line %d %d cycles after the owner's %s of way line 0%s)",
           r.index, r.snoop == SNP_INV ? "SNP_INV" : "SNP_SHARED", r.target, measured, r.store ? "store" : "load",
           r.reset_after ? ", then reset" : "");
  if (r.reset_after) {
    reset_block(env, r.reset_after);
  } else {
    EXPECT(env, access->accepted, "%s: the access was never accepted", what);
    if (!r.store && access->done && access->replays == 0 && access->done_cycle > access->accept_cycle + 4) ++swaps;
    if (!r.store)
      EXPECT(env, access->ld_rsp.status == LD_OK || access->ld_rsp.status == LD_ABORTED, "%s: the load returned %s",
             what, status_name(access->ld_rsp.status));
  }
  finish(env, r, what, r.reset_after != 0, tally, measured);
}

void eviction_series(Env& env, const char* test, int snoop, bool sibling) {
  bring_up(env);
  env.home.config().beat_swap = 0.0;
  PortWatch watch(env);
  FillHold hold(env);
  Tally tally;
  int index = 0;
  for (int offset = -kRaceReach; offset <= 2 * kRaceReach && !Log::get().stopped(); ++offset, ++index) {
    Round r;
    r.index = index;
    r.offset = offset;
    r.snoop = snoop;
    r.sibling = sibling;
    r.base = round_base(index);
    eviction_round(env, watch, hold, r, tally);
  }
  tally.print(test);
}

void swap_back_series(Env& env, const char* test, int target) {
  bring_up(env);
  env.home.config().latency_min = 6;
  env.home.config().latency_max = 20;
  Tally tally;
  int swaps = 0, loads = 0, index = 0;
  for (bool store : {false, true})
    for (int offset = -kRaceReach; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index) {
      Round r;
      r.index = index;
      r.offset = offset;
      r.store = store;
      r.target = target;
      r.snoop = store && target == 1 ? SNP_SHARED : SNP_INV;
      r.base = round_base(index);
      loads += !store;
      swap_back_round(env, r, tally, swaps);
    }
  tally.print(test);
  printf("%s: %d of %d loads of way line 0 took longer than a hit\n", test, swaps, loads);
}

}  // namespace

// Every snoop of a W line, whether it finds the line in the L1 or in the
// victim buffer, must abort its owner with CONFLICT_EXT (section 8, a W-line
// eviction racing an incoming invalidate), and memory must keep the
// pre-transaction image. The snoop is sent from 12 cycles before to 24
// cycles after the fill that evicts the line, which the owner's tracked
// store or the sibling's untracked load has missed.
STV_TEST(race_eviction_snoop_inv) { eviction_series(env, "race_eviction_snoop_inv", SNP_INV, false); }
STV_TEST(race_eviction_snoop_shared) { eviction_series(env, "race_eviction_snoop_shared", SNP_SHARED, false); }
STV_TEST(race_eviction_snoop_sibling) { eviction_series(env, "race_eviction_snoop_sibling", SNP_INV, true); }

// The owner's load or store of a line in the victim buffer, with a snoop of
// that line (swap_in) or of the line its swap-back evicts (swap_out), from
// 12 cycles before to 12 cycles after the access. Every round must abort
// the owner with CONFLICT_EXT at the snooped line.
STV_TEST(race_swap_back_snoop_in) { swap_back_series(env, "race_swap_back_snoop_in", 0); }
STV_TEST(race_swap_back_snoop_out) { swap_back_series(env, "race_swap_back_snoop_out", 1); }

// Both meetings with the block reset in the cycle after the later event
STV_TEST(race_eviction_snoop_reset) {
  bring_up(env);
  env.home.config().beat_swap = 0.0;
  PortWatch watch(env);
  FillHold hold(env);
  Tally tally;
  int index = 0;
  for (int offset = -kRaceReach; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index) {
    Round r;
    r.index = index;
    r.offset = offset;
    r.reset_after = 1;
    r.base = round_base(index);
    eviction_round(env, watch, hold, r, tally);
  }
  tally.print("race_eviction_snoop_reset");
}

STV_TEST(race_swap_back_snoop_reset) {
  bring_up(env);
  Tally tally;
  int swaps = 0, index = 0;
  for (int offset = -kRaceReach; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index) {
    Round r;
    r.index = index;
    r.offset = offset;
    r.store = true;
    r.reset_after = 1;
    r.base = round_base(index);
    swap_back_round(env, r, tally, swaps);
  }
  tally.print("race_swap_back_snoop_reset");
}
