// =============================================================================
// copy_steps.h : clean-copy setups shared by directed tests
// =============================================================================
#pragma once

#include <cstdint>
#include <initializer_list>
#include <map>
#include <vector>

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
// Writebacks at the fabric port
// =============================================================================
// Resends are not counted
class WritebackLog {
 public:
  WritebackLog(Env& env, PortWatch& watch) : env_(env) {
    watch.each_cycle = [this](uint64_t c) { sample(c); };
  }

  struct Entry {
    int op = -1;
    int id = -1;
    uint64_t line = 0;
    uint64_t sent = 0;
    uint64_t written = 0;   // last WDAT beat
    uint64_t answered = 0;  // RSP_COMP
    int beats = 0;
    LineData data;
  };

  void sample(uint64_t cycle) {
    const DutInputs& in = env_.in_;
    const DutOutputs& out = env_.out_;
    if (out.req_valid && !out.req.resend && out.req.op >= REQ_WB_FULL && out.req.op <= REQ_WB_KEEP_SHARED) {
      Entry e;
      e.op = out.req.op;
      e.id = out.req.id;
      e.line = out.req.line;
      e.sent = cycle;
      open_[e.id] = entries.size();
      entries.push_back(e);
    }
    if (out.wdat_valid && !out.wdat.snoop && open_.count(out.wdat.id)) {
      Entry& e = entries[open_[out.wdat.id]];
      for (int w = 0; w < 4; ++w) e.data.word[4 * out.wdat.beat + w] = out.wdat.data.word[w];
      e.data.poison |= uint8_t((out.wdat.data.poison & 0xf) << (4 * out.wdat.beat));
      if (++e.beats == 2) e.written = cycle;
    }
    if (in.rsp_valid && in.rsp.op == RSP_COMP && open_.count(in.rsp.id)) {
      entries[open_[in.rsp.id]].answered = cycle;
      open_.erase(in.rsp.id);
    }
  }

  // Writebacks sent and not yet answered
  int outstanding() const { return int(open_.size()); }

  std::vector<const Entry*> of(uint64_t line, uint64_t from = 0) const {
    std::vector<const Entry*> found;
    for (const Entry& e : entries)
      if (e.line == line && e.sent >= from) found.push_back(&e);
    return found;
  }

  const Entry* first(int op, uint64_t line, uint64_t from = 0) const {
    for (const Entry& e : entries)
      if (e.op == op && e.line == line && e.sent >= from) return &e;
    return nullptr;
  }

  // A writeback of the line sent while an earlier one waited for RSP_COMP
  bool overlapped(uint64_t line, uint64_t from = 0) const {
    uint64_t busy_until = 0;
    for (const Entry* e : of(line, from)) {
      if (busy_until != 0 && e->sent <= busy_until) return true;
      busy_until = e->answered != 0 ? e->answered : ~uint64_t(0);
    }
    return false;
  }

  std::vector<Entry> entries;

 private:
  const Env& env_;
  std::map<int, size_t> open_;
};

inline bool all_done(const std::vector<OpP>& ops) {
  for (const OpP& op : ops)
    if (!op->done) return false;
  return true;
}

// Every writeback RSP_COMP is held by the home node until release_writebacks
inline void hold_writebacks(Env& env) {
  env.home.answer_rule = [](int, int op, bool) {
    return op >= REQ_WB_FULL && op <= REQ_WB_KEEP_SHARED ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };
}

inline void release_writebacks(Env& env) {
  env.home.answer_rule = nullptr;
  for (int id = 0; id < (1 << kFabIdBits); ++id) env.home.release_answers(id);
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
