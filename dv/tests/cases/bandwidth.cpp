// =============================================================================
// bandwidth.cpp : sustained miss bandwidth on streaming load misses
// =============================================================================
#include "env.h"

using namespace stv;

namespace {

constexpr uint64_t kBase = 0x90000000ull;
constexpr double kTargetBytesPerCycle = 8.0;

// Loads kept in the core beyond the MSHRs, so that a freed MSHR is taken at once
constexpr size_t kLoadsInFlight = 24;

// Both threads load one word of each line of a stream of distinct lines, so
// every load misses. The stream passes the cache size long before the
// window opens, so the window also pays for the evictions of clean lines.
void miss_stream(Env& env, int latency, const char* name) {
  env.home.config().latency_min = latency;
  env.home.config().latency_max = latency;
  env.home.config().beat_swap = 0.0;
  env.reset(8);
  env.run(40);

  const uint64_t warmup = 4000;
  const uint64_t window = env.opt.cycles_given ? env.opt.cycles : 24000;
  env.core.replay_limit = 100000;

  uint64_t next_line = 0;
  env.per_cycle = [&](uint64_t c) {
    for (int t = 0; t < 2; ++t) {
      while (env.core.loads_in_flight(t) + env.core.queued(t) < kLoadsInFlight / 2) {
        env.core.load(t, kBase + next_line * kLineBytes + 8 * (next_line & 7));
        ++next_line;
      }
    }
    (void)c;
  };

  env.run(warmup);
  const uint64_t start = env.cycle();
  const uint64_t loads0 = env.core.loads_ok;
  const uint64_t fills0 = env.home.stats().fills;
  const uint64_t replays0 = env.core.loads_replayed;
  env.run(window);
  const uint64_t used = env.cycle() - start;
  const uint64_t loads = env.core.loads_ok - loads0;
  const uint64_t fills = env.home.stats().fills - fills0;
  env.per_cycle = nullptr;

  const double bytes_per_cycle = double(loads) * kLineBytes / double(used);
  printf("%s: %llu lines loaded in %llu cycles, %.3f B/cycle (%.2f cycles per line), %llu fills granted, "
         "%llu load replays, fabric latency %d cycles\n",
         name, (unsigned long long)loads, (unsigned long long)used, bytes_per_cycle,
         loads ? double(used) / double(loads) : 0.0, (unsigned long long)fills,
         (unsigned long long)(env.core.loads_replayed - replays0), latency);
  EXPECT(env, bytes_per_cycle >= kTargetBytesPerCycle, "miss bandwidth %.3f B/cycle, target %.1f B/cycle",
         bytes_per_cycle, kTargetBytesPerCycle);

  env.wait_idle(100000);
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================
// The requirement's case: 16 MSHRs cover a 128-cycle fabric latency.
STV_TEST(perf_miss_bandwidth) { miss_stream(env, 128, "perf_miss_bandwidth"); }

// At 32 cycles of latency 16 MSHRs could turn over a line every 2 to 3
// cycles, so the install path sets the rate.
STV_TEST(perf_install_rate) { miss_stream(env, 32, "perf_install_rate"); }
