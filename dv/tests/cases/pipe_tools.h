// =============================================================================
// pipe_tools.h : fabric port watcher for the pipeline meeting tests
// =============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <vector>

#include "case_tools.h"

namespace stv {
namespace cases {

constexpr uint64_t kWayStride = uint64_t(kSets) * kLineBytes;

// Requests, grants and snoop answers as they pass the fabric port
class PortWatch {
 public:
  struct Sent {
    uint64_t cycle;
    int op;
    uint64_t line;
  };
  struct Snoop {
    uint64_t sent = 0;
    uint64_t answered = 0;
    int answer = -1;
    int beats = 0;
    LineData data;
  };

  explicit PortWatch(Env& env) : env_(env) {
    env.per_cycle = [this](uint64_t c) {
      sample(c);
      if (each_cycle) each_cycle(c);
    };
  }
  ~PortWatch() { env_.per_cycle = nullptr; }

  int count(int op, uint64_t line, uint64_t from = 0) const {
    int n = 0;
    for (const auto& s : sent_) n += s.op == op && s.line == line && s.cycle >= from;
    return n;
  }
  uint64_t first(int op, uint64_t line, uint64_t from = 0) const {
    for (const auto& s : sent_)
      if (s.op == op && s.line == line && s.cycle >= from) return s.cycle;
    return 0;
  }
  // Requests that ask the home node for a line
  int reads(uint64_t line, uint64_t from = 0) const {
    return count(REQ_RD_SHARED, line, from) + count(REQ_RD_UNIQUE, line, from) + count(REQ_UPGRADE, line, from);
  }
  // Cycle of the last RDAT beat, or of RSP_GRANT_E, that granted the line
  uint64_t granted(uint64_t line, uint64_t from = 0) const {
    for (const auto& g : grants_)
      if (g.line == line && g.cycle >= from) return g.cycle;
    return 0;
  }
  // Cycle of the last WDAT beat of a writeback of the line
  uint64_t written(uint64_t line, uint64_t from = 0) const {
    for (const auto& w : written_)
      if (w.line == line && w.cycle >= from) return w.cycle;
    return 0;
  }
  // Last snoop of the line sent to the L1
  const Snoop& snoop(uint64_t line) { return snoops_[line]; }

  std::function<void(uint64_t)> each_cycle;

 private:
  void sample(uint64_t c) {
    const DutInputs& in = env_.in_;
    const DutOutputs& out = env_.out_;

    // Requests
    if (out.req_valid && !out.req.resend) {
      sent_.push_back({c, out.req.op, out.req.line});
      if (out.req.op <= REQ_UPGRADE) {
        id_line_[out.req.id] = out.req.line;
        beats_[out.req.id] = 0;
      }
      if (out.req.op >= REQ_WB_FULL && out.req.op <= REQ_WB_KEEP_SHARED) wb_line_[out.req.id] = out.req.line;
    }
    if (out.wdat_valid && !out.wdat.snoop && out.wdat.beat == 1 && wb_line_.count(out.wdat.id))
      written_.push_back({c, REQ_WB_FULL, wb_line_[out.wdat.id]});

    // Grants
    if (in.rdat_valid && id_line_.count(in.rdat.id) && ++beats_[in.rdat.id] == 2)
      grants_.push_back({c, REQ_RD_SHARED, id_line_[in.rdat.id]});
    if (in.rsp_valid && in.rsp.op == RSP_GRANT_E && id_line_.count(in.rsp.id))
      grants_.push_back({c, REQ_UPGRADE, id_line_[in.rsp.id]});

    // Snoops and their answers
    if (in.snp_valid) {
      snoop_line_[in.snp.id] = in.snp.line;
      snoops_[in.snp.line] = Snoop();
      snoops_[in.snp.line].sent = c;
    }
    if (out.srsp_valid && snoop_line_.count(out.srsp.id)) {
      Snoop& s = snoops_[snoop_line_[out.srsp.id]];
      s.answered = c;
      s.answer = out.srsp.op;
    }
    if (out.wdat_valid && out.wdat.snoop && snoop_line_.count(out.wdat.id)) {
      Snoop& s = snoops_[snoop_line_[out.wdat.id]];
      for (int w = 0; w < 4; ++w) s.data.word[4 * out.wdat.beat + w] = out.wdat.data.word[w];
      ++s.beats;
    }
  }

  Env& env_;
  std::vector<Sent> sent_;
  std::vector<Sent> grants_;
  std::vector<Sent> written_;
  std::map<int, uint64_t> wb_line_;
  std::map<int, uint64_t> id_line_;
  std::map<int, int> beats_;
  std::map<int, uint64_t> snoop_line_;
  std::map<uint64_t, Snoop> snoops_;
};

}  // namespace cases
}  // namespace stv
