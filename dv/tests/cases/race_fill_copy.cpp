// =============================================================================
// race_fill_copy.cpp : fills of a set swept across stores waiting for copies
// =============================================================================
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80c00000ull;
constexpr int kSetsUsed = 64;

struct Round {
  int index = 0;
  int offset = 0;
  int copies = 1;  // dirty lines given a tracked store, way lines 0 up
  int reset_after = 0;
  uint64_t base = 0;
  uint64_t way(int i) const { return base + kWayStride * uint64_t(i); }
  uint64_t dirty_value(int i) const { return 0x0d1e000000000000ull | (uint64_t(index) << 8) | uint64_t(i); }
  uint64_t tracked_value(int i) const { return 0x7ac0000000000000ull | (uint64_t(index) << 8) | uint64_t(i); }
};

void run_round(Env& env, PortWatch& watch, FillHold& hold, const Round& r, Tally& tally) {
  char what[200];

  // Every way dirty, way line 0 written first
  for (int i = 0; i < kWays; ++i) env.do_store(1, r.way(i), r.dirty_value(i));
  settle(env);
  const uint64_t from = env.cycle();

  // The sibling's miss of a ninth line waits at the home node
  env.do_tx(0, OP_TXBEGIN);
  hold.arm(r.way(kWays));
  OpP fill = env.core.load(1, r.way(kWays));
  if (!hold.wait_held()) return;

  // Its beats and thread 0's first tracked store `offset` cycles apart, the
  // other tracked stores right behind the first
  std::vector<OpP> stores;
  uint64_t released = 0;
  place(
      env, r.offset,
      [&] {
        released = env.cycle();
        hold.release();
      },
      [&] {
        for (int i = 0; i < r.copies; ++i) stores.push_back(env.core.store(0, r.way(i) + 8, r.tracked_value(i)));
      });
  env.run(1);
  const int measured = stores[0]->accepted ? int(long(stores[0]->accept_cycle) - long(released)) : r.offset;
  snprintf(what, sizeof what, "round %d (%d tracked stores to dirty lines, the first %d cycles after a fill of the "
           "set%s)", r.index, r.copies, measured, r.reset_after ? ", then reset" : "");

  if (r.reset_after) {
    reset_after_meeting(env, r.reset_after, tally, measured, what);
  } else {
    env.wait(fill, 4000);
    for (auto& s : stores) env.wait(s, 4000);
    env.do_tx(0, OP_TXSTAT);
    env.wait_idle(20000);
    OpP end = env.do_tx(0, OP_TXEND);
    EXPECT(env, end->done && end->tx_rsp.status == TX_OK, "%s: TXEND returned %d cause %s, and nothing conflicted",
           what, end->tx_rsp.status, cause_name(end->tx_rsp.cause));
    EXPECT(env, fill->ld_rsp.status == LD_OK, "%s: the ninth line's load returned %s", what,
           status_name(fill->ld_rsp.status));

    // Each stored line was either copied once or evicted ahead of its store
    int copied = 0, evicted = 0;
    for (int i = 0; i < r.copies; ++i) {
      const uint64_t line = line_of(r.way(i));
      const int keep = watch.count(REQ_WB_KEEP_EXCL, line, from);
      const int full = watch.count(REQ_WB_FULL, line, from);
      copied += keep;
      evicted += full;
      EXPECT(env, keep + full >= 1 && keep <= 1, "%s: way line %d sent %d WB_KEEP_EXCL and %d WB_FULL", what, i, keep,
             full);
    }
    tally.add(measured, std::to_string(copied) + " copies, " + std::to_string(evicted) + " stored lines evicted");
  }
  env.wait_idle();
  std::vector<uint64_t> lines;
  for (int i = 0; i <= kWays; ++i) lines.push_back(r.way(i));
  memory_matches(env, lines, 2, what);
  env.do_load(0, r.way(0) + 8);
}

Round make(int index, int offset, int copies) {
  Round r;
  r.index = index;
  r.offset = offset;
  r.copies = copies;
  r.base = kBase + kLineBytes * uint64_t(index % kSetsUsed) +
           kWayStride * uint64_t(2 * kWays) * uint64_t(index / kSetsUsed);
  return r;
}

void series(Env& env, const char* test, int copies) {
  bring_up(env);
  env.home.config().beat_swap = 0.0;
  PortWatch watch(env);
  FillHold hold(env);
  Tally tally;
  int index = 0;
  for (int offset = -kRaceReach; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index)
    run_round(env, watch, hold, make(index, offset, copies), tally);
  tally.print(test);
}

}  // namespace

// Every way of a set is dirty, and thread 0's tracked stores to 1, 2 or 4 of
// those lines need clean copies, so their lines are held (one copy under way,
// two waiting, and with four stores one store parked for a copy register).
// The sibling's fill of a ninth line of the set arrives from 12 cycles before
// to 12 cycles after the first store. The install must take a way that no
// copy holds (section 4.3), the transaction must commit, and memory must
// match the serial image for every line.
STV_TEST(race_fill_copy_1) { series(env, "race_fill_copy_1", 1); }
STV_TEST(race_fill_copy_2) { series(env, "race_fill_copy_2", 2); }
STV_TEST(race_fill_copy_4) { series(env, "race_fill_copy_4", 4); }

// Two copies, with the block reset in the cycle after the later event
STV_TEST(race_fill_copy_reset) {
  bring_up(env);
  env.home.config().beat_swap = 0.0;
  PortWatch watch(env);
  FillHold hold(env);
  Tally tally;
  int index = 0;
  for (int offset = -kRaceReach; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index) {
    Round r = make(index, offset, 2);
    r.reset_after = 1;
    run_round(env, watch, hold, r, tally);
  }
  tally.print("race_fill_copy_reset");
}
