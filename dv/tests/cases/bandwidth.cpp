// =============================================================================
// bandwidth.cpp : sustained miss bandwidth on streaming load misses
// =============================================================================
#include <array>
#include "env.h"

using namespace stv;

namespace {

constexpr uint64_t kBase = 0x90000000ull;
constexpr double kTargetBytesPerCycle = 8.0;

// Loads kept in the core beyond the MSHRs, so that a freed MSHR is taken at once
constexpr size_t kLoadsInFlight = 24;

// One MSHR use as seen at the fabric port: its REQ, its last RDAT beat and
// the next REQ of the same id
class MshrUses {
 public:
  void observe(const Env& env, uint64_t c) {
    const DutOutputs& out = env.out_;
    const DutInputs& in = env.in_;
    if (out.req_valid && out.req.id < kMshrs && !out.req.resend && out.req.op <= REQ_UPGRADE) {
      Id& id = ids_[size_t(out.req.id)];
      if (id.sent && id.last_beat != 0 && id.req >= from_) {
        fabric_ += id.last_beat - id.req;
        own_ += c - id.last_beat;
        ++uses_;
      }
      id = Id();
      id.sent = true;
      id.req = c;
    }
    if (in.rdat_valid && in.rdat.id < kMshrs) {
      Id& id = ids_[size_t(in.rdat.id)];
      if (id.sent && ++id.beats == 2) id.last_beat = c;
    }
  }
  void start(uint64_t c) { from_ = c; }
  uint64_t uses() const { return uses_; }
  double fabric() const { return uses_ ? double(fabric_) / double(uses_) : 0.0; }
  double own() const { return uses_ ? double(own_) / double(uses_) : 0.0; }

 private:
  struct Id {
    bool sent = false;
    int beats = 0;
    uint64_t req = 0;
    uint64_t last_beat = 0;
  };
  std::array<Id, kMshrs> ids_{};
  uint64_t from_ = ~0ull;
  uint64_t uses_ = 0;
  uint64_t fabric_ = 0;
  uint64_t own_ = 0;
};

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
  MshrUses uses;
  env.per_cycle = [&](uint64_t c) {
    for (int t = 0; t < 2; ++t) {
      while (env.core.loads_in_flight(t) + env.core.queued(t) < kLoadsInFlight / 2) {
        env.core.load(t, kBase + next_line * kLineBytes + 8 * (next_line & 7));
        ++next_line;
      }
    }
    uses.observe(env, c);
  };

  env.run(warmup);
  const uint64_t start = env.cycle();
  const uint64_t loads0 = env.core.loads_ok;
  const uint64_t fills0 = env.home.stats().fills;
  const uint64_t replays0 = env.core.loads_replayed;
  uses.start(start);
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
  // The fabric part runs from the REQ to the last RDAT beat, and the L1's own
  // part from that beat to the next REQ of the same MSHR
  printf("%s: %.2f cycles per MSHR use over %llu uses, %.2f in the fabric and %.2f in the L1\n", name,
         uses.fabric() + uses.own(), (unsigned long long)uses.uses(), uses.fabric(), uses.own());
  EXPECT(env, uses.uses() > 0, "no MSHR use was measured in the window");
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
