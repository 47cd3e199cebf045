// =============================================================================
// copy_steps.h : clean-copy setups shared by directed tests
// =============================================================================
#pragma once

#include <cstdint>
#include <initializer_list>

#include "pipe_tools.h"

namespace stv {
namespace cases {

// =============================================================================
// Copy of Y behind a second copy of X
// =============================================================================
struct CopyWait {
  uint64_t x = 0;
  uint64_t y = 0;
  uint64_t tag = 0;
  uint64_t from = 0;         // after X and Y were made dirty
  uint64_t second_from = 0;  // before X's second copy was asked for
  OpP store;                 // thread 1's tracked store to Y
};

// Thread 0 asks for a second clean copy of dirty X, which waits for the held
// RSP_COMP of the first one. Thread 1's tracked store to dirty Y then needs
// its own copy. The step returns `delay` cycles after that store is accepted,
// with the home node answering in 2 cycles.
inline CopyWait wait_for_copy(Env& env, PortWatch& watch, uint64_t base, int round, int held, int delay) {
  CopyWait w;
  w.x = base + kLineBytes * uint64_t(2 * round);
  w.y = w.x + kLineBytes;
  w.tag = uint64_t(round) << 8;
  const int latency_min = env.home.config().latency_min;
  const int latency_max = env.home.config().latency_max;

  // X and Y dirty
  for (int word = 0; word < 2; ++word) {
    env.do_store(0, w.x + 8 * uint64_t(word), 0x1100000000000000ull | w.tag | uint64_t(word));
    env.do_store(0, w.y + 8 * uint64_t(word), 0x2200000000000000ull | w.tag | uint64_t(word));
  }
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
  w.from = env.cycle();

  // First copy of X, its RSP_COMP held
  env.home.config().latency_min = held;
  env.home.config().latency_max = held;
  env.do_tx(0, OP_TXBEGIN);
  env.core.store(0, w.x, 0x3300000000000000ull | w.tag);
  const uint64_t from = w.from;
  const uint64_t x = w.x;
  env.run_until([&] { return watch.first(REQ_WB_KEEP_EXCL, line_of(x), from) != 0; }, 400,
                "the first clean copy of X");
  env.run(4);
  env.home.config().latency_min = latency_min;
  env.home.config().latency_max = latency_max;
  OpP commit = env.do_tx(0, OP_TXEND);
  EXPECT(env, commit->tx_rsp.status == TX_OK, "round %d: first transaction of thread 0 ended with %d", round,
         commit->tx_rsp.status);

  // Second copy of X waits in the copy engine
  w.second_from = env.cycle();
  env.do_tx(0, OP_TXBEGIN);
  env.core.store(0, w.x + 8, 0x4400000000000000ull | w.tag);
  env.run(20);

  // Tracked store to Y
  env.do_tx(1, OP_TXBEGIN);
  w.store = env.core.store(1, w.y, 0x5500000000000000ull | w.tag);
  OpP store = w.store;
  env.run_until([&] { return store->accepted; }, 200, "the tracked store to Y");
  env.run(uint64_t(delay));
  env.home.config().latency_min = 2;
  env.home.config().latency_max = 2;
  return w;
}

// =============================================================================
// Committed image in memory
// =============================================================================
// Both lines are snooped out, then the first two words of each must hold the
// serial image
inline void check_memory(Env& env, const CopyWait& w, bool skip_y, const char* label, int round, int delay) {
  env.home.send_snoop_to_l1(SNP_INV, line_of(w.x), env.cycle());
  env.home.send_snoop_to_l1(SNP_INV, line_of(w.y), env.cycle());
  env.wait_idle(10000);
  for (uint64_t line : {w.x, w.y}) {
    if (skip_y && line == w.y) continue;
    for (int word = 0; word < 2; ++word) {
      const uint64_t want = env.serial.committed(line + 8 * uint64_t(word));
      const uint64_t got = env.home.memory(line_of(line)).word[word];
      EXPECT(env, got == want, "round %d (%s, delay %d): memory word %d of line 0x%llx holds 0x%llx, 0x%llx expected",
             round, label, delay, word, (unsigned long long)line, (unsigned long long)got, (unsigned long long)want);
    }
  }
}

}  // namespace cases
}  // namespace stv
