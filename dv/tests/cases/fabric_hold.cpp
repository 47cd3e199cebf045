// =============================================================================
// fabric_hold.cpp : Requests waiting in the REQ holding registers
// =============================================================================
#include <cstdio>
#include <map>
#include <vector>

#include "case_tools.h"
#include "env.h"
#include "fabric_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80a40000ull;
constexpr uint64_t kSetStride = uint64_t(kSets) * kLineBytes;

struct PortEvent {
  uint64_t cycle;
  bool wdat;
  bool snoop;
  int id;
  int beat;
};

}  // namespace

// With one REQ credit and the credit gate closed, an eviction's WB_FULL
// waits in stv_fab while WDAT credits are plentiful. Its data must stay back
// until the REQ has left, and snoop data of another line must still pass.
STV_TEST(fabric_wb_data_behind_held_request) {
  env.home.config().req_credits = 1;
  bring_up(env);

  // A full set of dirty lines, and one dirty line elsewhere for the snoop
  for (int way = 0; way < kWays; ++way) env.core.store(0, kBase + kSetStride * uint64_t(way), 0x7100 + uint64_t(way));
  const uint64_t snooped = kBase + 0x40;
  env.core.store(0, snooped, 0x7200);
  env.wait_idle();

  // Stores retire before their misses are done, and one credit serialises the misses
  env.run(2000);

  std::vector<PortEvent> events;
  CreditGate gate;
  env.per_cycle = [&](uint64_t c) {
    if (env.out_.req_valid && !env.out_.req.resend &&
        (env.out_.req.op == REQ_WB_FULL || env.out_.req.op == REQ_WB_KEEP_SHARED))
      events.push_back({c, false, false, env.out_.req.id, 0});
    if (env.out_.wdat_valid)
      events.push_back({c, true, env.out_.wdat.snoop, env.out_.wdat.id, env.out_.wdat.beat});
    gate.step(env, c);
  };

  // The store miss takes the only credit, and its fill evicts a dirty way
  gate.closed = true;
  env.core.store(0, kBase + kSetStride * uint64_t(kWays), 0x7300);
  env.run(300);
  int early_wb_beats = 0;
  for (const auto& e : events) early_wb_beats += e.wdat && !e.snoop;
  EXPECT(env, early_wb_beats == 0, "%d writeback beats left while their REQ waited for a credit", early_wb_beats);

  // Snoop data is not held behind the waiting writeback
  env.home.send_snoop_to_l1(SNP_INV, line_of(snooped), env.cycle());
  env.run(200);
  int snoop_beats = 0;
  for (const auto& e : events) snoop_beats += e.wdat && e.snoop;
  EXPECT(env, snoop_beats == 2, "%d snoop data beats left while the writeback waited, 2 expected", snoop_beats);

  gate.closed = false;
  env.wait_idle();
  env.per_cycle = nullptr;

  // Every writeback's first beat leaves after its REQ, in a later cycle
  std::map<int, uint64_t> req_cycle;
  int writebacks = 0;
  for (const auto& e : events) {
    if (!e.wdat) {
      req_cycle[e.id] = e.cycle;
      ++writebacks;
    } else if (!e.snoop && e.beat == 0) {
      auto it = req_cycle.find(e.id);
      EXPECT(env, it != req_cycle.end() && it->second < e.cycle,
             "writeback data of id %d left in cycle %llu without an earlier REQ", e.id, (unsigned long long)e.cycle);
      if (it != req_cycle.end()) req_cycle.erase(it);
    }
  }
  printf("fabric_wb_data_behind_held_request: %d writebacks, %d snoop beats while the REQ waited\n", writebacks,
         snoop_beats);
  EXPECT(env, writebacks > 0, "no writeback was sent");

  // The evicted and snooped lines read back their data
  OpP evicted = env.core.load(1, kBase);
  OpP snoop_line = env.core.load(1, snooped);
  env.wait(evicted, 2000);
  env.wait(snoop_line, 2000);
  env.wait_idle();
}
