// =============================================================================
// race_steps.h : offset sweeps and image checks for the race tests
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "pipe_tools.h"

namespace stv {
namespace cases {

constexpr int kRaceReach = 12;

// Outcome counts
class Tally {
 public:
  void add(int offset, const std::string& outcome) { counts_[outcome][offset]++; }
  void print(const char* test) const {
    for (const auto& kv : counts_) {
      int total = 0;
      int lo = 1000, hi = -1000;
      for (const auto& o : kv.second) {
        total += o.second;
        lo = std::min(lo, o.first);
        hi = std::max(hi, o.first);
      }
      printf("%s: %s in %d rounds, offsets %d to %d\n", test, kv.first.c_str(), total, lo, hi);
    }
  }

 private:
  std::map<std::string, std::map<int, int>> counts_;
};

// Runs `first` and `second` offset cycles apart, the second one first when
// the offset is negative. Each is handed over in the cycle it is due.
inline void place(Env& env, int offset, const std::function<void()>& first, const std::function<void()>& second) {
  if (offset < 0) {
    second();
    env.run(uint64_t(-offset));
    first();
  } else {
    first();
    env.run(uint64_t(offset));
    second();
  }
}

// Cycles from a snoop's release at the home node to its SNP on the port
inline uint64_t snoop_lag(Env& env, PortWatch& watch, uint64_t line_addr) {
  env.do_load(1, line_addr);
  env.wait_idle();
  const uint64_t sent = env.cycle() + 2;
  env.home.send_snoop_to_l1(SNP_INV, line_of(line_addr), sent);
  env.wait_idle();
  const uint64_t seen = watch.snoop(line_of(line_addr)).sent;
  EXPECT(env, seen >= sent, "the calibration snoop never reached the L1");
  return seen >= sent ? seen - sent : 0;
}

// Holds the answer to the L1's next read of one line until released
class FillHold {
 public:
  explicit FillHold(Env& env) : env_(env) {
    env.home.on_l1_request = [this](uint64_t, const FabReq& q) {
      if (armed_ && q.line == line_ && q.op <= REQ_UPGRADE && !q.resend) id_ = q.id;
    };
    env.home.answer_rule = [this](int id, int, bool repeat) {
      return armed_ && id == id_ && !repeat ? int(ANSWER_HOLD) : int(ANSWER_SEND);
    };
  }
  ~FillHold() {
    env_.home.on_l1_request = nullptr;
    env_.home.answer_rule = nullptr;
  }
  void arm(uint64_t addr) {
    line_ = line_of(addr);
    id_ = -1;
    armed_ = true;
  }
  bool held() const { return id_ >= 0 && env_.home.held_answers(id_) > 0; }
  bool wait_held(uint64_t limit = 4000) {
    return env_.run_until([this] { return held(); }, limit, "the answer to the held read");
  }
  // The beats reach the L1 in this cycle and the next
  void release() {
    armed_ = false;
    if (id_ >= 0) env_.home.release_answers(id_);
  }

 private:
  Env& env_;
  uint64_t line_ = 0;
  int id_ = -1;
  bool armed_ = false;
};

// The directed snooper writes one word of the line once an SNP_INV of it is
// answered without data, as a requester that took the line would. A later
// fill of the line must then bring the new word.
class SnoopWrite {
 public:
  explicit SnoopWrite(Env& env) : env_(env), chained_(env.home.on_snoop_answered) {
    env.home.on_snoop_answered = [this](uint64_t c, const FabSnp& s, int answer) {
      if (chained_) chained_(c, s, answer);
      if (armed_ && s.op == SNP_INV && s.line == line_of(addr_) && answer == SRSP_ACK) write(c);
    };
  }
  ~SnoopWrite() { env_.home.on_snoop_answered = chained_; }
  void arm(uint64_t addr, uint64_t value) {
    addr_ = word_addr(addr);
    value_ = value;
    armed_ = true;
    wrote_ = false;
  }
  void disarm() { armed_ = false; }
  bool wrote() const { return wrote_; }
  uint64_t value() const { return value_; }

 private:
  void write(uint64_t cycle) {
    armed_ = false;
    wrote_ = true;
    env_.home.memory(line_of(addr_)).word[(addr_ >> 3) & 7] = value_;
    std::string why;
    if (!env_.serial.commit(kWriterAgentBase + 12, cycle, {}, {{addr_, 0xff, value_}}, why))
      STV_FAIL(cycle, "harness: the snooper's write was refused: %s", why.c_str());
  }

  Env& env_;
  std::function<void(uint64_t, const FabSnp&, int)> chained_;
  uint64_t addr_ = 0;
  uint64_t value_ = 0;
  bool armed_ = false;
  bool wrote_ = false;
};

// Takes the line home with SNP_INV and compares each word with the serial image
inline bool memory_matches(Env& env, uint64_t line_addr, int words, const char* what) {
  env.wait_idle();
  env.home.send_snoop_to_l1(SNP_INV, line_of(line_addr), env.cycle());
  env.wait_idle();
  bool ok = true;
  for (int w = 0; w < words; ++w) {
    const uint64_t a = line_addr + 8 * uint64_t(w);
    const uint64_t want = env.serial.committed(a);
    const uint64_t got = env.home.memory(line_of(a)).word[w];
    if (got != want) {
      STV_FAIL(env.cycle(), "%s: memory word %d of line 0x%llx holds 0x%llx, the serial image 0x%llx", what, w,
               (unsigned long long)line_addr, (unsigned long long)got, (unsigned long long)want);
      ok = false;
    }
  }
  return ok;
}

// The same for several lines, whose snoops are queued together
inline bool memory_matches(Env& env, const std::vector<uint64_t>& lines, int words, const char* what) {
  env.wait_idle();
  for (uint64_t a : lines) env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
  env.wait_idle();
  bool ok = true;
  for (uint64_t line_addr : lines)
    for (int w = 0; w < words; ++w) {
      const uint64_t a = line_addr + 8 * uint64_t(w);
      const uint64_t want = env.serial.committed(a);
      const uint64_t got = env.home.memory(line_of(a)).word[w];
      if (got != want) {
        STV_FAIL(env.cycle(), "%s: memory word %d of line 0x%llx holds 0x%llx, the serial image 0x%llx", what, w,
                 (unsigned long long)line_addr, (unsigned long long)got, (unsigned long long)want);
        ok = false;
      }
    }
  return ok;
}

// Both threads idle and answered, with every store performed
inline void settle(Env& env) {
  env.do_tx(0, OP_TXSTAT);
  env.do_tx(1, OP_TXSTAT);
  env.wait_idle();
}

// After a reset: both threads idle with no cause, as section 11 gives
inline void expect_clean_threads(Env& env, const char* what) {
  for (int t = 0; t < kThreads; ++t) {
    OpP s = env.do_tx(t, OP_TXSTAT);
    EXPECT(env, s->done && s->tx_rsp.status == TX_OK && s->tx_rsp.depth == 0 && s->tx_rsp.cause == CAUSE_NONE,
           "%s: TXSTAT of thread %d after reset returned status %d depth %d cause %s", what, t, s->tx_rsp.status,
           s->tx_rsp.depth, cause_name(s->tx_rsp.cause));
  }
}

// Block reset held for four cycles, then four cycles out of reset
inline void pulse_reset(Env& env) {
  env.hold_reset(true);
  env.run(4);
  env.hold_reset(false);
  env.run(4);
}

// Reset in the given cycle after the later event, then the checks of section 11
inline void reset_after_meeting(Env& env, int after, Tally& tally, int measured, const char* what) {
  env.run(uint64_t(after - 1));
  pulse_reset(env);
  env.wait_idle();
  tally.add(measured, "reset");
  expect_clean_threads(env, what);
}

}  // namespace cases
}  // namespace stv
