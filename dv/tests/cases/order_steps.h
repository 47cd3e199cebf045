// =============================================================================
// order_steps.h : fences, abort notes and checks of the store order tests
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "case_tools.h"

namespace stv {
namespace cases {

// TXBEGIN and TXEND on both threads, then idle
inline void fence(Env& env) {
  for (int t = 0; t < 2; ++t) {
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();
}

// The word as memory holds it once the line is snooped out
inline uint64_t memory_word(Env& env, uint64_t addr) {
  env.home.send_snoop_to_l1(SNP_INV, line_of(addr), env.cycle());
  env.wait_idle(10000);
  return env.home.memory(line_of(addr)).word[(addr >> 3) & 7];
}

inline std::string thread_name(int thread) { return "thread " + std::to_string(thread); }

// First abort note of each thread
struct AbortNotes {
  uint64_t cycle[kThreads] = {0, 0};
  int cause[kThreads] = {CAUSE_NONE, CAUSE_NONE};

  void clear() {
    for (int t = 0; t < kThreads; ++t) {
      cycle[t] = 0;
      cause[t] = CAUSE_NONE;
    }
  }

  void sample(const Env& env, uint64_t now) {
    for (int t = 0; t < kThreads; ++t)
      if (env.out_.abort_valid[t] && !cycle[t]) {
        cycle[t] = now;
        cause[t] = env.out_.abort_note[t].cause;
      }
  }
};

// =============================================================================
// Checks
// =============================================================================
// Failures carry the prefix of the round. With a sink they are collected
// there instead of failing the test at once.
class RoundChecks {
 public:
  explicit RoundChecks(Env& env, std::vector<std::string>* sink = nullptr) : env_(env), sink_(sink) {}

  void prefix(const std::string& text) { prefix_ = text; }

  template <typename... Args>
  bool expect(bool ok, const char* format, Args... args) {
    if (ok) return true;
    char text[400];
    snprintf(text, sizeof text, format, args...);
    if (sink_)
      sink_->push_back(text);
    else
      STV_FAIL(env_.cycle(), "%s: %s", prefix_.c_str(), text);
    return false;
  }

  bool load(const OpP& op, const std::string& what, uint64_t want) {
    return expect(op->ld_rsp.status == LD_OK && op->ld_rsp.data == want, "%s returned %s 0x%llx, LD_OK 0x%llx expected",
                  what.c_str(), status_name(op->ld_rsp.status), (unsigned long long)op->ld_rsp.data,
                  (unsigned long long)want);
  }

  bool no_note(const AbortNotes& notes, int thread, const std::string& who) {
    return expect(!notes.cycle[thread], "%s got an abort note with cause %s", who.c_str(),
                  cause_name(notes.cause[thread]));
  }

  bool conflict_note(const AbortNotes& notes, int thread, const std::string& who) {
    return expect(notes.cycle[thread] && notes.cause[thread] == CAUSE_CONFLICT_SIB,
                  "%s's abort note %s with cause %s, CONFLICT_SIB expected", who.c_str(),
                  notes.cycle[thread] ? "came" : "never came", cause_name(notes.cause[thread]));
  }

  bool commit(const OpP& end, const std::string& what) {
    return expect(end->tx_rsp.status == TX_OK, "%s returned status %d cause %s, a commit expected", what.c_str(),
                  end->tx_rsp.status, cause_name(end->tx_rsp.cause));
  }

  bool conflict_end(const OpP& end, const std::string& what) {
    return expect(end->tx_rsp.status == TX_ABORTED && end->tx_rsp.cause == CAUSE_CONFLICT_SIB,
                  "%s returned status %d cause %s, ABORTED with CONFLICT_SIB expected", what.c_str(),
                  end->tx_rsp.status, cause_name(end->tx_rsp.cause));
  }

  // The same, naming the line of the conflict
  bool conflict_end_at(const OpP& end, const std::string& what, uint64_t line_addr) {
    const TxRsp& rsp = end->tx_rsp;
    return expect(rsp.status == TX_ABORTED && rsp.cause == CAUSE_CONFLICT_SIB && rsp.conflict_valid &&
                      rsp.conflict_addr == line_addr,
                  "%s returned status %d cause %s address 0x%llx, ABORTED with CONFLICT_SIB at 0x%llx expected",
                  what.c_str(), rsp.status, cause_name(rsp.cause), (unsigned long long)rsp.conflict_addr,
                  (unsigned long long)line_addr);
  }

 protected:
  Env& env_;
  std::vector<std::string>* sink_;
  std::string prefix_;
};

// =============================================================================
// Rounds
// =============================================================================
// Names each round by its row and lists the failed rows at the end
class RoundLog : public RoundChecks {
 public:
  RoundLog(Env& env, const char* test) : RoundChecks(env), test_(test) {}

  int round() const { return round_; }
  const std::string& row() const { return row_; }

  void begin(const std::string& row) {
    row_ = row;
    prefix(std::string(test_) + ": round " + std::to_string(round_) + ": " + row);
    count_ = Log::get().count();
  }

  void end() {
    if (Log::get().count() > count_) failed_.push_back("round " + std::to_string(round_) + ": " + row_);
    ++round_;
  }

  void summary() const {
    printf("%s: %d rounds, %zu failed\n", test_, round_, failed_.size());
    for (const std::string& row : failed_) printf("%s: failed %s\n", test_, row.c_str());
  }

  void trace() const {
    if (env_.opt.verbose) printf("%s: round %d: %s\n", test_, round_, row_.c_str());
  }

 private:
  const char* test_;
  int round_ = 0;
  std::string row_;
  size_t count_ = 0;
  std::vector<std::string> failed_;
};

}  // namespace cases
}  // namespace stv
