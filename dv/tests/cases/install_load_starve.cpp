// =============================================================================
// install_load_starve.cpp : install behind loads on its banks
// =============================================================================
#include <string>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x801B0000ull;

// Whole-line write bound of the meeting-point table
constexpr uint64_t kInstallBound = 16;
constexpr uint64_t kNever = ~uint64_t(0);
constexpr uint64_t kWait = 3000;
constexpr int kLatency = 40;

std::string cycles(uint64_t n) {
  return n == kNever ? "more than " + std::to_string(kWait) + " cycles" : std::to_string(n) + " cycles";
}

}  // namespace

// Thread 0 reads word 3 of a line on both load ports in every cycle, so bank 3
// of that half is never left free. Thread 1 then misses on word 5 of another
// line of the same half, and the time from the last fill beat to the answer of
// that load is taken with and without the loads. The install must take bank 3
// from the loads, so the time with them may exceed the time without them by
// the install bound at most.
STV_TEST(install_load_starve) {
  bring_up(env);
  PortWatch watch(env);
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;

  const uint64_t hot = kBase + 3 * 8;
  bool hammer = false;
  env.core.stream = [&](int t, bool store) -> OpP {
    if (!hammer || store || t != 0) return nullptr;
    return env.core.load(0, hot);
  };
  env.do_load(0, hot);
  env.wait_idle();

  auto miss_time = [&](uint64_t line, bool loads, uint64_t* replays) -> uint64_t {
    const uint64_t replayed0 = env.core.loads_replayed;
    if (loads) {
      hammer = true;
      env.run(20);
    }
    const uint64_t from = env.cycle();
    OpP miss = env.core.load(1, line + 5 * 8);
    env.run_until([&] { return miss->done; }, kWait, "the load waiting for the install");
    const uint64_t filled = watch.granted(line_of(line), from);
    uint64_t took = miss->done && filled ? miss->done_cycle - filled : kNever;
    EXPECT(env, !miss->done || miss->ld_rsp.status == LD_OK, "the load waiting for the install returned %s",
           status_name(miss->ld_rsp.status));
    hammer = false;
    env.run_until([&] { return env.core.idle(0); }, kWait, "the loads on the busy bank to finish");
    env.wait_idle();
    if (replays) *replays = env.core.loads_replayed - replayed0;
    return took;
  };

  const uint64_t quiet = miss_time(kBase + 2 * kLineBytes, false, nullptr);
  if (Log::get().stopped()) return;
  uint64_t replays = 0;
  const uint64_t loaded = miss_time(kBase + 4 * kLineBytes, true, &replays);
  env.core.stream = nullptr;
  printf("install_load_starve: load answered %s after the last fill beat without loads, %s with two loads per "
         "cycle on a bank of the line, %llu loads replayed\n",
         cycles(quiet).c_str(), cycles(loaded).c_str(), (unsigned long long)replays);
  EXPECT(env, loaded != kNever && quiet != kNever && loaded <= quiet + kInstallBound,
         "install: load answered after %s with loads on the bank and %s without, %llu cycles more at most",
         cycles(loaded).c_str(), cycles(quiet).c_str(), (unsigned long long)kInstallBound);
  EXPECT(env, replays >= 1, "no load returned LD_REPLAY, so the bank was not taken from the loads");
}
