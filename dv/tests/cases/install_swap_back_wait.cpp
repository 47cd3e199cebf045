// =============================================================================
// install_swap_back_wait.cpp : swap-back installs holding both install entries
// =============================================================================
#include <cstdio>
#include <functional>
#include <vector>

#include "copy_steps.h"
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x81000000ull;
constexpr int kSwapSets[] = {5, 9};
constexpr int kFillSet = 13;
constexpr int kCopySet = 20;
constexpr uint64_t kHeldCycles[] = {200, 1000};
constexpr uint64_t kWatchdog = 6000;
constexpr uint64_t kLostTimeout = 200;

uint64_t line_at(int set, int way_tag, int round) {
  return kBase + 0x100000 * uint64_t(round) + kLineBytes * uint64_t(set) + kWayStride * uint64_t(way_tag);
}

int waiting(const std::vector<OpP>& ops) {
  int n = 0;
  for (const OpP& op : ops) n += !op->done;
  return n;
}

// In sets A and B thread 0's transaction stores to eight lines each, and a
// plain store of thread 1 to a ninth line of each set then moves one of the
// written lines to the victim buffer and leaves a dirty line without R or W in
// its place. Sixteen clean copies of thread 0 take every writeback entry while
// the home node keeps their RSP_COMP back by the rule in force. Thread 0 then
// loads its lines of A and B, so the lines in the victim buffer are swapped
// back, and each install must evict the dirty line and so waits for a
// writeback entry. A load miss of thread 1 to a third set follows, whose set
// may be full of dirty lines as well. The loads are returned in `ops`, the
// third set's load last.
bool swap_back_setup(Env& env, const WritebackLog& log, int round, bool dirty_fill,
                     const std::function<int(int, int, bool)>& rule, std::vector<OpP>& ops) {
  if (dirty_fill) {
    for (int way = 0; way < kWays; ++way)
      env.core.store(1, line_at(kFillSet, way + 1, round), 0xf100000000000000ull | uint64_t(way));
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
  }

  // Committed dirty lines for the copies
  for (int k = 0; k < kWbEntries; ++k)
    env.core.store(1, line_at(kCopySet + k, 0, round), 0x1c00000000000000ull | uint64_t(k));
  env.do_tx(1, OP_TXSTAT);
  env.wait_idle();

  // Written lines, and a dirty line that pushes one out
  env.do_tx(0, OP_TXBEGIN);
  for (int set : kSwapSets)
    for (int way = 0; way < kWays; ++way)
      env.core.store(0, line_at(set, way, round), 0x5a00000000000000ull | uint64_t(set << 8 | way));
  env.do_tx(0, OP_TXSTAT);
  for (int set : kSwapSets) env.core.store(1, line_at(set, kWays, round), 0xd100000000000000ull | uint64_t(set));
  env.do_tx(1, OP_TXSTAT);
  env.wait_idle();

  // Copies take every writeback entry
  env.home.answer_rule = rule;
  for (int k = 0; k < kWbEntries; ++k)
    env.core.store(0, line_at(kCopySet + k, 0, round) + 8, 0x3c00000000000000ull | uint64_t(k));
  if (!env.run_until([&] { return log.outstanding() == kWbEntries; }, 4000, "a full writeback buffer")) return false;

  // Swap-backs in both sets, then a fill of a third set
  for (int set : kSwapSets)
    for (int way = 0; way < kWays; ++way) ops.push_back(env.core.load(0, line_at(set, way, round)));
  env.run(40);
  ops.push_back(env.core.load(1, line_at(kFillSet, 0, round)));
  return true;
}

}  // namespace

// The home node holds every writeback RSP_COMP for a while and then sends
// them. Every access must then complete within the watchdog, with the data
// the reference model expects, and thread 0 commits.
STV_TEST(install_swap_back_wait) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  int round = 0;
  for (int pass = 0; pass < 4 && !Log::get().stopped(); ++pass, ++round) {
    const bool dirty_fill = pass >= 2;
    const uint64_t held = kHeldCycles[pass % 2];
    std::vector<OpP> ops;
    const uint64_t from = env.cycle();
    if (!swap_back_setup(env, log, round, dirty_fill, [](int, int op, bool) {
          return op >= REQ_WB_FULL && op <= REQ_WB_KEEP_SHARED ? int(ANSWER_HOLD) : int(ANSWER_SEND);
        }, ops))
      break;
    env.run(held);
    printf("install_swap_back_wait: %s third set, RSP_COMP held %llu cycles, %d of %zu loads still waiting, the "
           "third set's fill %s\n",
           dirty_fill ? "dirty" : "empty", (unsigned long long)held, waiting(ops), ops.size(),
           ops.back()->done ? "done" : "waiting");

    // Answers flow again
    release_writebacks(env);
    const uint64_t released = env.cycle();
    env.run_until([&] { return all_done(ops); }, kWatchdog, "every load after the answers were sent");
    EXPECT(env, all_done(ops), "held %llu cycles: %d loads had not completed %llu cycles after the answers were sent",
           (unsigned long long)held, waiting(ops), (unsigned long long)kWatchdog);
    for (const OpP& op : ops)
      EXPECT(env, !op->done || op->ld_rsp.status == LD_OK, "held %llu cycles: load of 0x%llx returned %s",
             (unsigned long long)held, (unsigned long long)op->ld.addr, status_name(op->ld_rsp.status));
    if (all_done(ops))
      printf("install_swap_back_wait: every load done %llu cycles after the answers were sent, %d writebacks of the "
             "swapped sets\n",
             (unsigned long long)(env.cycle() - released),
             int(log.of(line_of(line_at(kSwapSets[0], kWays, round)), from).size() +
                 log.of(line_of(line_at(kSwapSets[1], kWays, round)), from).size()));
    OpP end = env.do_tx(0, OP_TXEND);
    EXPECT(env, end->done && end->tx_rsp.status == TX_OK, "held %llu cycles: thread 0's TXEND returned %s cause %s",
           (unsigned long long)held, end->tx_rsp.status ? "ABORTED" : "OK", cause_name(end->tx_rsp.cause));
    env.wait_idle(20000);
  }
}

// As above with the third set full of dirty lines, but the home node never
// answers the sixteen copies or their resends, so each copy fails when its
// resend reaches FAB_TIMEOUT and frees its entry. Every access must complete
// within the watchdog after two timeouts.
STV_TEST(install_swap_back_lost) {
  bring_up(env);
  set_timeout(env, kLostTimeout);
  env.home.config().latency_min = 20;
  env.home.config().latency_max = 20;
  env.ref.provoked.fabric = true;
  PortWatch watch(env);
  WritebackLog log(env, watch);
  std::vector<OpP> ops;
  const uint64_t resends = env.home.stats().resends;
  if (!swap_back_setup(env, log, 0, true, [](int, int op, bool) {
        return op >= REQ_WB_FULL && op <= REQ_WB_KEEP_SHARED ? int(ANSWER_LOSE) : int(ANSWER_SEND);
      }, ops))
    return;
  const uint64_t from = env.cycle();
  env.run(100);
  printf("install_swap_back_lost: %d of %zu loads waiting 100 cycles after the third set's load\n", waiting(ops),
         ops.size());
  env.run_until([&] { return env.home.stats().resends >= resends + kWbEntries; }, 4 * kLostTimeout,
                "the resends of the sixteen copies");
  env.run(80);
  env.home.answer_rule = nullptr;
  env.run_until([&] { return all_done(ops); }, 2 * kLostTimeout + kWatchdog, "every load after the copies failed");
  EXPECT(env, all_done(ops), "%d loads had not completed %llu cycles after the copies were resent", waiting(ops),
         (unsigned long long)(env.cycle() - from));
  for (const OpP& op : ops)
    EXPECT(env, !op->done || op->ld_rsp.status == LD_OK, "load of 0x%llx returned %s", (unsigned long long)op->ld.addr,
           status_name(op->ld_rsp.status));
  if (all_done(ops))
    printf("install_swap_back_lost: every load done %llu cycles after the third set's load\n",
           (unsigned long long)(env.cycle() - from));
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->done && end->tx_rsp.status == TX_OK, "thread 0's TXEND returned %s cause %s",
         end->tx_rsp.status ? "ABORTED" : "OK", cause_name(end->tx_rsp.cause));
  env.wait_idle(20000);
}
