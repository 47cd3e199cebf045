// =============================================================================
// vb_swap_back_drain.cpp : swap-back reads around a commit and its drain
// =============================================================================
#include <cstdio>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80190000ull;
constexpr uint64_t kSlowBase = 0x801c0000ull;
constexpr int kLatency = 40;
constexpr int kEarliest = -14;
constexpr int kLatest = 3;
constexpr int kHitLatency = 4;

struct Round {
  int offset = 0;  // load acceptance minus the TXEND response
  int drain = 0;   // WB_FULL of the line minus the load acceptance, 0 if none
  int latency = 0;
  bool fetched = false;
  bool ended = true;
};

// One transaction of thread 0 writes kWays + 1 + spill lines of one set, so
// the oldest 1 + spill of them move to the victim buffer. A store to a line
// outside the cache then keeps the TXEND waiting for its fill, and a load of
// victim line `target` is presented `after` cycles after the last data beat
// of that fill, behind the TXEND and before its response. With `suspend` the
// transaction is suspended first, so the load is untracked. A negative
// `after` runs the transaction without the load.
Round run_round(Env& env, PortWatch& watch, int round, bool suspend, int spill, int target, int after,
                uint64_t* latency) {
  const uint64_t set_base = kBase + kLineBytes * uint64_t(round);
  auto line_addr = [&](int i) { return set_base + kWayStride * uint64_t(i); };
  auto value_of = [&](int i) { return 0x3c3c000000000000ull | (uint64_t(round) << 8) | uint64_t(i); };
  Round result;

  // Victim lines in place
  env.do_tx(0, OP_TXBEGIN);
  for (int i = 0; i <= kWays + spill; ++i) env.do_store(0, line_addr(i), value_of(i));
  env.wait_idle();
  EXPECT(env, !env.ref.thread(0).doomed, "round %d: thread 0 aborted while it wrote the set", round);
  if (suspend) env.do_tx(0, OP_TXSUSPEND);

  // Slow store, TXEND, and the load behind it
  const uint64_t from = env.cycle();
  const uint64_t slow = kSlowBase + kLineBytes * uint64_t(round + kSets / 2);
  env.core.store(0, slow, value_of(99));
  OpP end = env.core.txop(0, OP_TXEND);
  OpP load;
  watch.each_cycle = [&](uint64_t) {
    const uint64_t granted = watch.granted(line_of(slow), from);
    if (after < 0 || load || !end->accepted || !granted) return;
    load = env.core.load(0, line_addr(target));
    load->not_before = granted + uint64_t(after);
  };
  env.wait(end, 2000);
  if (after >= 0) {
    env.run_until([&] { return load != nullptr; }, 200, "the load behind the TXEND");
    if (load) env.wait(load, 3000);
  }
  watch.each_cycle = nullptr;
  EXPECT(env, end->tx_rsp.status == TX_OK, "round %d: TXEND returned %d cause %s", round, end->tx_rsp.status,
         cause_name(end->tx_rsp.cause));
  if (latency) *latency = end->done_cycle - watch.granted(line_of(slow), from);

  if (load && !load->done) result.ended = false;
  if (load && load->done) {
    const uint64_t line = line_of(line_addr(target));
    const uint64_t drain = watch.first(REQ_WB_FULL, line, from);
    uint64_t read = 0;
    for (int op : {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE}) {
      const uint64_t c = watch.first(op, line, from);
      if (c && (!read || c < read)) read = c;
    }
    result.offset = int(int64_t(load->first_accept) - int64_t(end->done_cycle));
    result.drain = drain ? int(int64_t(drain) - int64_t(load->first_accept)) : 0;
    result.latency = int(load->done_cycle - load->first_accept);
    result.fetched = read != 0;
    EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == value_of(target),
           "round %d: load of victim line %d accepted %d cycles from the commit point returned %s 0x%llx, 0x%llx "
           "expected",
           round, target, result.offset, status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data,
           (unsigned long long)value_of(target));
    if (result.fetched)
      EXPECT(env, drain && drain < read, "round %d: victim line %d was read from the home node before its writeback",
             round, target);
  }
  env.wait_idle();
  return result;
}

// The load is swept from kEarliest to kLatest cycles around the commit point,
// for the first victim line that the drain takes and for the second one
void sweep(Env& env, const char* name, bool suspend) {
  bring_up(env);
  PortWatch watch(env);
  const int latency_min = env.home.config().latency_min;
  const int latency_max = env.home.config().latency_max;
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.core.loads_pass_txend = true;

  // Last fill beat of the slow store to the TXEND response, without the load
  uint64_t latency = 0;
  int round = 0;
  run_round(env, watch, round++, suspend, 0, 0, -1, &latency);
  printf("%s: TXEND answered %llu cycles after the slow store's fill\n", name, (unsigned long long)latency);

  int swapped = 0;
  int fetched = 0;
  int hits = 0;
  for (int target = 0; target < 2 && !Log::get().stopped(); ++target) {
    for (int step = kEarliest; step <= kLatest && !Log::get().stopped(); ++step) {
      const int after = int(latency) + step;
      if (after < 1) continue;
      Round r = run_round(env, watch, round++, suspend, 1, target, after, nullptr);
      if (!r.ended) {
        printf("%s: victim line %d, load %d cycles after the fill never answered\n", name, target, after);
        break;
      }
      const bool hit = !r.fetched && r.latency <= kHitLatency;
      const char* how = r.fetched ? "fetched after its writeback" : (hit ? "hit in the L1" : "moved back");
      if (r.drain)
        printf("%s: victim line %d, load at %+d from the commit point, %s after %d cycles, WB_FULL at %+d\n", name,
               target, r.offset, how, r.latency, r.drain);
      else
        printf("%s: victim line %d, load at %+d from the commit point, %s after %d cycles, no WB_FULL\n", name,
               target, r.offset, how, r.latency);
      if (r.fetched)
        ++fetched;
      else if (hit)
        ++hits;
      else
        ++swapped;
    }
  }
  printf("%s: %d loads moved their line back, %d fetched it after the writeback, %d hit\n", name, swapped, fetched,
         hits);
  EXPECT(env, swapped > 0 && fetched > 0, "the sweep did not reach both sides of the commit point");

  env.core.loads_pass_txend = false;
  env.home.config().latency_min = latency_min;
  env.home.config().latency_max = latency_max;
}

}  // namespace

// A load that follows a TXEND before its response finds the thread's own
// victim line still speculative and asks to move it back, while the commit
// turns the entry into a committed entry that starts to drain at once. Every
// load must end with the committed value, moved back or fetched after its
// writeback. The suspended transaction makes the load untracked.
STV_TEST(vb_swap_back_drain_sweep) { sweep(env, "vb_swap_back_drain_sweep", true); }

// The same sweep with tracked loads, which are accepted in the transaction
// and answered after its commit point
STV_TEST(vb_swap_back_drain_tracked) { sweep(env, "vb_swap_back_drain_tracked", false); }
