// =============================================================================
// store_drain_busy_banks.cpp : line read behind a store on a busy bank
// =============================================================================
#include <algorithm>
#include <string>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80160000ull;

// Drain bound of the meeting-point table, while the other whole-line read
// engine is idle, then the 16-cycle bound of the line read itself
constexpr uint64_t kDrainBound = 48;
constexpr uint64_t kLineReadBound = 16;
constexpr uint64_t kNever = ~uint64_t(0);
constexpr uint64_t kWait = 3000;

std::string cycles(uint64_t n) {
  return n == kNever ? "more than " + std::to_string(kWait) + " cycles" : std::to_string(n) + " cycles";
}

struct Hammer {
  Env& env;
  uint64_t word;
  bool on = false;
  Hammer(Env& e, uint64_t w) : env(e), word(w) {
    env.core.stream = [this](int t, bool store) -> OpP {
      if (!on || store || t != 0) return nullptr;
      return env.core.load(0, word);
    };
  }
  ~Hammer() { env.core.stream = nullptr; }
};

}  // namespace

// Thread 0 reads word 3 of another line on both load ports in every cycle,
// so bank 3 is never left free. Thread 1's plain store to word 3 of X then
// waits in the store data buffer, and a whole-line read of X must drain it
// first. The snoop data case times an SNP_SHARED of dirty X from the snoop
// to its answer, and the clean copy case times a tracked store to dirty X
// from its acceptance to the answer of the TXSTAT behind it. The writeback
// case stores to word 3 of every way of a set, then misses on a ninth line
// of the set, and times the eviction from the last fill beat to the last
// data beat of the victim's writeback. Each time with the loads may exceed
// the time without them by the drain bound and the line read bound at most.
STV_TEST(store_drain_busy_banks) {
  bring_up(env);
  PortWatch watch(env);
  const uint64_t hot = kBase + 0x4000 + 3 * 8;
  Hammer hammer(env, hot);
  env.do_load(0, hot);
  env.wait_idle();

  auto hammer_on = [&] {
    hammer.on = true;
    env.run(20);
  };
  auto hammer_off = [&] {
    hammer.on = false;
    env.run_until([&] { return env.core.idle(0); }, 2000, "the loads on the busy bank to finish");
  };

  // Snoop data
  auto snoop_time = [&](uint64_t x, bool loads) -> uint64_t {
    env.do_store(1, x, 0x1616000000000000ull | x);
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    if (loads) hammer_on();
    env.do_store(1, x + 3 * 8, 0x3333000000000000ull | x);
    env.run(4);
    const uint64_t asked = env.cycle();
    const PortWatch::Snoop& s = watch.snoop(line_of(x));
    env.home.send_snoop_to_l1(SNP_SHARED, line_of(x), asked);
    env.run_until([&] { return s.sent >= asked && s.answered != 0; }, kWait, "the snoop answer");
    uint64_t took = s.answered && s.sent >= asked ? s.answered - s.sent : kNever;
    EXPECT(env, s.answer == SRSP_ACK_DATA, "SNP_SHARED of dirty X answered %d, ACK_DATA expected", s.answer);
    if (loads) hammer_off();
    env.wait_idle();
    return took;
  };
  const uint64_t snoop_quiet = snoop_time(kBase, false);
  const uint64_t snoop_loaded = snoop_time(kBase + 0x40 * 2, true);
  printf("store_drain_busy_banks: snoop answered %s after it was sent without loads, %s with loads on the "
         "bank of its stored word\n",
         cycles(snoop_quiet).c_str(), cycles(snoop_loaded).c_str());
  EXPECT(env,
         snoop_loaded != kNever && snoop_quiet != kNever &&
             snoop_loaded <= snoop_quiet + kDrainBound + kLineReadBound,
         "snoop data: answered after %s with loads on the bank and %s without, %llu cycles more at most",
         cycles(snoop_loaded).c_str(), cycles(snoop_quiet).c_str(), (unsigned long long)(kDrainBound + kLineReadBound));

  if (Log::get().stopped()) return;

  // Clean copy
  auto copy_time = [&](uint64_t x, bool loads) -> uint64_t {
    env.do_store(1, x, 0x1919000000000000ull | x);
    env.do_tx(1, OP_TXBEGIN);
    env.do_tx(1, OP_TXEND);
    env.wait_idle();
    if (loads) hammer_on();
    env.do_store(1, x + 3 * 8, 0x3939000000000000ull | x);
    env.do_tx(1, OP_TXBEGIN);
    OpP tracked = env.do_store(1, x + 5 * 8, 0x5959000000000000ull | x);
    OpP stat = env.core.txop(1, OP_TXSTAT);
    env.run_until([&] { return stat->done; }, kWait, "the tracked store behind the clean copy");
    uint64_t took = stat->done ? stat->done_cycle - tracked->accept_cycle : kNever;
    if (loads) hammer_off();
    env.wait(stat);
    OpP end = env.do_tx(1, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_OK, "TXEND after the clean copy returned %d cause %s", end->tx_rsp.status,
           cause_name(end->tx_rsp.cause));
    env.wait_idle();
    return took;
  };
  const uint64_t copy_quiet = copy_time(kBase + 0x40 * 4, false);
  const uint64_t copy_loaded = copy_time(kBase + 0x40 * 6, true);
  printf("store_drain_busy_banks: tracked store performed %s after acceptance without loads, %s with loads "
         "on the bank of the line's stored word\n",
         cycles(copy_quiet).c_str(), cycles(copy_loaded).c_str());
  EXPECT(env,
         copy_loaded != kNever && copy_quiet != kNever && copy_loaded <= copy_quiet + kDrainBound + kLineReadBound,
         "clean copy: store performed after %s with loads on the bank and %s without, %llu cycles more at most",
         cycles(copy_loaded).c_str(), cycles(copy_quiet).c_str(), (unsigned long long)(kDrainBound + kLineReadBound));
  if (Log::get().stopped()) return;

  // Writeback
  auto evict_time = [&](uint64_t set_base, bool loads) -> uint64_t {
    auto way_line = [&](int i) { return set_base + kWayStride * uint64_t(i); };
    for (int i = 0; i < kWays; ++i) env.do_load(1, way_line(i));
    env.wait_idle();
    if (loads) hammer_on();
    for (int i = 0; i < kWays; ++i) env.do_store(1, way_line(i) + 3 * 8, 0x7373000000000000ull | uint64_t(i));
    env.run(4);
    const uint64_t from = env.cycle();
    OpP miss = env.core.load(1, way_line(kWays));
    auto evicted = [&] {
      uint64_t last = 0;
      for (int i = 0; i < kWays; ++i) last = std::max(last, watch.written(line_of(way_line(i)), from));
      return last;
    };
    env.run_until([&] { return watch.granted(line_of(way_line(kWays)), from) && evicted(); }, kWait,
                  "the eviction of a way with a store data buffer entry");
    uint64_t granted = watch.granted(line_of(way_line(kWays)), from);
    uint64_t took = granted && evicted() ? evicted() - granted : kNever;
    if (loads) hammer_off();
    env.wait(miss);
    env.wait_idle();
    return took;
  };
  const uint64_t evict_quiet = evict_time(kBase + 0x400, false);
  const uint64_t evict_loaded = evict_time(kBase + 0x480, true);
  printf("store_drain_busy_banks: victim written back %s after the fill without loads, %s with loads on the bank of "
         "its stored words\n",
         cycles(evict_quiet).c_str(), cycles(evict_loaded).c_str());
  EXPECT(env,
         evict_loaded != kNever && evict_quiet != kNever && evict_loaded <= evict_quiet + kDrainBound + kLineReadBound,
         "writeback: victim written back after %s with loads on the bank and %s without, %llu cycles more at most",
         cycles(evict_loaded).c_str(), cycles(evict_quiet).c_str(), (unsigned long long)(kDrainBound + kLineReadBound));
}
