// =============================================================================
// install_load_starve.cpp : install and word repair behind loads on a bank
// =============================================================================
#include <string>

#include "pipe_tools.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x801B0000ull;

// Whole-line write bound of the meeting-point table, and the 9 cycles from
// the first refusal of a corrected-word write-back to its grant
constexpr uint64_t kInstallBound = 16;
constexpr uint64_t kWriteBackBound = 9;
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

// A full store places a single-bit error in word 3 of a dirty line X, and
// thread 0 then reads word 3 of another line of the same half on both load
// ports in every cycle, so that bank is never left free. Thread 1 reads the
// word of X once, which finds the error and asks for the corrected word to be
// written back, and reads it again the write-back bound after its answer. The
// second read must find the word repaired, so DATA_CE rises by one.
STV_TEST(correction_load_starve) {
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  const uint64_t word = kBase + 0x2000 + 3 * 8;
  const uint64_t hot = kBase + 0x2000 + 2 * kLineBytes + 3 * 8;
  env.do_store(0, word, 0x1111000000000000ull);
  env.do_load(0, hot);

  // An empty transaction's TXEND waits until the thread's earlier stores are
  // in their banks, so the armed flip lands in the second store
  auto fence = [&] {
    env.do_tx(0, OP_TXBEGIN);
    env.do_tx(0, OP_TXEND);
    env.wait_idle();
  };
  fence();
  if (!arm(env, reg::kInjData, 1, 5, 5)) return;
  env.do_store(0, word, 0x2222000000000000ull);
  if (!injected(env)) return;
  fence();

  const uint32_t ce0 = read(env, reg::cnt_err(reg::kDataCe));
  const uint64_t replayed0 = env.core.loads_replayed;
  bool hammer = true;
  env.core.stream = [&](int t, bool store) -> OpP {
    if (!hammer || store || t != 0) return nullptr;
    return env.core.load(0, hot);
  };
  env.run(20);
  OpP first = env.core.load(1, word, SIZE_8, 0);
  env.run_until([&] { return first->done; }, kWait, "the first read of the word");
  env.run(kWriteBackBound);
  OpP second = env.core.load(1, word, SIZE_8, 0);
  env.run_until([&] { return second->done; }, kWait, "the second read of the word");
  hammer = false;
  env.run_until([&] { return env.core.idle(0); }, kWait, "the loads on the bank to finish");
  env.core.stream = nullptr;
  env.wait_idle();
  const uint32_t counted = read(env, reg::cnt_err(reg::kDataCe)) - ce0;
  const uint64_t replays = env.core.loads_replayed - replayed0;

  printf("correction_load_starve: DATA_CE rose by %u over two reads of the word with two loads per cycle on its "
         "bank, %llu loads replayed\n",
         counted, (unsigned long long)replays);
  EXPECT(env, first->ld_rsp.status == LD_OK && second->ld_rsp.status == LD_OK, "the reads returned %s and %s",
         status_name(first->ld_rsp.status), status_name(second->ld_rsp.status));
  EXPECT(env, counted == 1,
         "DATA_CE rose by %u, 1 expected: the corrected word was not written back within %llu cycles while loads "
         "held its bank",
         counted, (unsigned long long)kWriteBackBound);
}
