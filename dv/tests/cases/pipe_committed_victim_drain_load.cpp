// =============================================================================
// pipe_committed_victim_drain_load.cpp : load of a draining committed victim
// =============================================================================
#include <vector>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x80150000ull;
}

// Thread 1 writes 16 lines of one set in a transaction, so 8 of them move to
// the victim buffer, and commits. Those entries are then committed and drain
// one by one as WB_FULL. Thread 0 loads all 16 lines, two per cycle, from 1
// to 12 cycles after the TXEND response, which puts loads of victim lines in
// the cycles around their drains. Each load must return the committed value,
// from the entry, after moving it back, or by missing after its writeback.
STV_TEST(pipe_committed_victim_drain_load) {
  bring_up(env);
  PortWatch watch(env);
  int drains = 0;
  for (int round = 0; round < 12 && !Log::get().stopped(); ++round) {
    const uint64_t set_base = kBase + kLineBytes * uint64_t(round);
    auto way_line = [&](int i) { return set_base + kWayStride * uint64_t(i) + 8 * uint64_t((round + i) % 8); };
    auto value_of = [&](int i) { return 0x0909000000000000ull | (uint64_t(round) << 8) | uint64_t(i); };

    // Half the write set in the victim buffer
    env.do_tx(1, OP_TXBEGIN);
    for (int i = 0; i < 2 * kWays; ++i) env.do_store(1, way_line(i), value_of(i));
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    EXPECT(env, !env.ref.thread(1).doomed, "round %d: thread 1 aborted while it wrote the set", round);

    // Commit, then the loads
    const uint64_t from = env.cycle();
    std::vector<OpP> loads;
    OpP end = env.core.txop(1, OP_TXEND);
    watch.each_cycle = [&](uint64_t c) {
      if (!loads.empty() || !end->done) return;
      for (int i = 0; i < 2 * kWays; ++i) {
        OpP load = env.core.load(0, way_line(i), SIZE_8, i & 1);
        load->not_before = c + 1 + uint64_t(round) + uint64_t(i / 2);
        loads.push_back(load);
      }
    };
    env.wait(end);
    env.run_until([&] { return !loads.empty(); }, 100, "the loads after the commit");
    for (const OpP& load : loads) env.wait(load);
    watch.each_cycle = nullptr;
    EXPECT(env, end->tx_rsp.status == TX_OK, "round %d: TXEND returned %d cause %s", round, end->tx_rsp.status,
           cause_name(end->tx_rsp.cause));

    for (int i = 0; i < int(loads.size()); ++i) {
      const OpP& load = loads[size_t(i)];
      uint64_t drain = watch.first(REQ_WB_FULL, line_of(way_line(i)), from);
      drains += drain != 0;
      EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == value_of(i),
             "round %d: load of way line %d, %lld cycles from its WB_FULL, returned %s 0x%llx, 0x%llx expected", round,
             i, drain ? (long long)load->first_accept - (long long)drain : 0LL, status_name(load->ld_rsp.status),
             (unsigned long long)load->ld_rsp.data, (unsigned long long)value_of(i));
    }
    env.wait_idle();
  }
  printf("pipe_committed_victim_drain_load: %d committed victim lines drained as WB_FULL in 12 rounds\n", drains);
  EXPECT(env, drains > 0, "no committed victim line drained, so no load met a drain");
}
