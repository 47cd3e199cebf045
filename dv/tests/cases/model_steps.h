// =============================================================================
// model_steps.h : steps shared by the protocol-model directed tests
// =============================================================================
#pragma once

#include <cstdint>
#include <vector>

#include "case_tools.h"

namespace stv {
namespace cases {

constexpr uint64_t kSetStride = uint64_t(kSets) * kLineBytes;
constexpr int kPhantomB = 13;  // directed requesters without a cache model
constexpr int kPhantomC = 14;

// =============================================================================
// Fabric records
// =============================================================================
struct SentReq {
  uint64_t cycle;
  FabReq req;
};

struct SeenAnswer {
  uint64_t cycle;
  int id;
  int gen;
  bool data;
};

class FabricLog {
 public:
  explicit FabricLog(Env& env) : env_(env) {
    env.home.on_l1_request = [this](uint64_t c, const FabReq& q) { reqs.push_back({c, q}); };
  }
  ~FabricLog() { env_.home.on_l1_request = nullptr; }

  // Answers as the L1 sees them on RSP and RDAT, called from per_cycle
  void sample(uint64_t c) {
    if (env_.in_.rsp_valid) answers.push_back({c, env_.in_.rsp.id, env_.in_.rsp.gen, false});
    if (env_.in_.rdat_valid) answers.push_back({c, env_.in_.rdat.id, env_.in_.rdat.gen, true});
  }

  int count(int op, uint64_t line = ~uint64_t(0), uint64_t from = 0, int resend = -1) const {
    int n = 0;
    for (const auto& r : reqs)
      n += r.req.op == op && (line == ~uint64_t(0) || r.req.line == line) && r.cycle >= from &&
           (resend < 0 || r.req.resend == resend);
    return n;
  }

  const SentReq* last(int op, uint64_t line = ~uint64_t(0)) const {
    for (auto it = reqs.rbegin(); it != reqs.rend(); ++it)
      if (it->req.op == op && (line == ~uint64_t(0) || it->req.line == line)) return &*it;
    return nullptr;
  }

  // Answers of an id from a cycle on, RDAT beats counted once per line
  std::vector<SeenAnswer> answers_of(int id, uint64_t from) const {
    std::vector<SeenAnswer> out;
    int beats = 0;
    for (const auto& a : answers) {
      if (a.id != id || a.cycle < from) continue;
      if (a.data && beats++ % 2 == 1) continue;
      out.push_back(a);
    }
    return out;
  }

  std::vector<SentReq> reqs;
  std::vector<SeenAnswer> answers;

 private:
  Env& env_;
};

// =============================================================================
// Escalation
// =============================================================================
// Constrained aborts of the thread, each from a snoop of its read line,
// until its count has reached 4
inline void saturate_aborts(Env& env, int thread, uint64_t addr) {
  while (env.ref.thread(thread).consecutive < kEscalateAborts && !Log::get().stopped()) {
    env.do_tx(thread, OP_TXBEGIN, true);
    env.do_load(thread, addr);
    env.home.send_snoop_to_l1(SNP_INV, line_of(addr), env.cycle());
    env.run_until([&] { return env.ref.thread(thread).doomed; }, 2000, "the abort of a constrained attempt");
    env.do_tx(thread, OP_TXEND);
  }
}

// An escalated transaction is open and not doomed in either thread
inline bool l1_escalated(const Env& env) {
  for (int t = 0; t < 2; ++t) {
    const RefThread& th = env.ref.thread(t);
    if (th.escalated && th.depth > 0 && !th.doomed) return true;
  }
  return false;
}

inline void watch_token(Env& env) {
  env.home.l1_escalated = [&env] { return l1_escalated(env); };
}

// Registers and home node agree on FAB_TIMEOUT
inline void set_timeout(Env& env, uint64_t cycles) {
  env.apb_write(reg::kFabTimeout, uint32_t(cycles));
  env.home.config().fab_timeout = cycles;
}

inline void clear_rules(Env& env) {
  env.home.answer_rule = nullptr;
  env.home.hold_request = nullptr;
}

}  // namespace cases
}  // namespace stv
