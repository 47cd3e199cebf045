// =============================================================================
// meet_a_install.cpp : two installs into one set
// =============================================================================
#include <cstdio>
#include <set>
#include <vector>

#include "case_tools.h"
#include "env.h"
#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80b80000ull;
constexpr int kLatency = 24;
constexpr int kLastDelay = 20;

}  // namespace

// Every way of the set holds a dirty line. Two loads then miss on two new
// lines of the set, the second one 0 to 20 cycles after the first, and the
// home node answers both after the same fixed latency, so the fills arrive
// that far apart. Each install must take its own victim: exactly two of the
// eight dirty lines are written back, once each, both new lines then hit,
// and the six others are still held.
STV_TEST(meet_a_two_installs_one_set) {
  bring_up(env);
  PortWatch watch(env);
  int close = 0;
  std::vector<int> gaps;

  for (int delay = 0; delay <= kLastDelay && !Log::get().stopped(); ++delay) {
    const uint64_t set_base = kBase + kLineBytes * uint64_t(delay);
    auto way_line = [&](int k) { return set_base + kWayStride * uint64_t(k); };

    // Fill the set with dirty lines
    for (int k = 0; k < kWays; ++k)
      env.do_store(0, way_line(k), 0x6600000000000000ull | (uint64_t(delay) << 8) | uint64_t(k));
    env.do_tx(0, OP_TXBEGIN);
    env.do_tx(0, OP_TXEND);
    env.wait_idle();

    // Two misses into the set
    const int latency_min = env.home.config().latency_min;
    const int latency_max = env.home.config().latency_max;
    env.home.config().latency_min = kLatency;
    env.home.config().latency_max = kLatency;
    const uint64_t from = env.cycle();
    const uint64_t first = way_line(kWays);
    const uint64_t second = way_line(kWays + 1);
    OpP load0 = env.core.load(0, first + 8, SIZE_8, 0);
    env.run(uint64_t(delay));
    OpP load1 = env.core.load(1, second + 16, SIZE_8, 1);
    env.wait(load0);
    env.wait(load1);
    env.wait_idle();
    env.home.config().latency_min = latency_min;
    env.home.config().latency_max = latency_max;
    if (Log::get().stopped()) break;

    const uint64_t granted0 = watch.granted(line_of(first), from);
    const uint64_t granted1 = watch.granted(line_of(second), from);
    const int gap = int(granted1 > granted0 ? granted1 - granted0 : granted0 - granted1);
    gaps.push_back(gap);
    close += gap <= 8;

    EXPECT(env, load0->ld_rsp.status == LD_OK && load1->ld_rsp.status == LD_OK, "delay %d: the loads returned %s and %s",
           delay, status_name(load0->ld_rsp.status), status_name(load1->ld_rsp.status));

    // Victims
    std::set<uint64_t> victims;
    int writebacks = 0;
    for (int k = 0; k < kWays; ++k) {
      const int count = watch.count(REQ_WB_FULL, line_of(way_line(k)), from);
      writebacks += count;
      if (count) victims.insert(way_line(k));
    }
    EXPECT(env, writebacks == 2 && victims.size() == 2,
           "delay %d: %d WB_FULL from %zu of the eight dirty lines, two lines written back once expected", delay,
           writebacks, victims.size());

    // Residents
    const uint64_t check_from = env.cycle();
    env.do_load(1, first);
    env.do_load(1, second);
    EXPECT(env, watch.reads(line_of(first), check_from) == 0 && watch.reads(line_of(second), check_from) == 0,
           "delay %d: a newly installed line missed when loaded again", delay);
    // Victims are not loaded, because a refetch would push out another line
    for (int k = 0; k < kWays; ++k) {
      const uint64_t line = way_line(k);
      if (victims.count(line)) continue;
      const uint64_t before = env.cycle();
      env.do_load(1, line + 8);
      EXPECT(env, watch.reads(line_of(line), before) == 0,
             "delay %d: way line %d was not written back but missed when loaded again", delay, k);
    }
    env.wait_idle();
  }

  printf("meet_a_two_installs_one_set: grant gaps");
  for (int gap : gaps) printf(" %d", gap);
  printf(" cycles, %d rounds with the fills at most 8 cycles apart\n", close);
  printf("  the harness does not see an install start or end, so the two installs working in the set together is "
         "inferred from the grant gaps and not shown\n");
  EXPECT(env, close >= 1, "the two fills never arrived within 8 cycles of each other");
}
