// =============================================================================
// agent.cpp : transaction-level cache with the same TM rules as the L1
// =============================================================================
#include "agent.h"

namespace stv {

Agent::Agent(int index, HomeNode& home, Serial& serial, const AgentConfig& cfg, uint64_t seed)
    : index_(index),
      writer_(kWriterAgentBase + index),
      home_(home),
      serial_(serial),
      cfg_(cfg),
      rng_(seed * 131 + uint64_t(index)) {
  next_time_ = uint64_t(rng_.range(cfg_.think_min, cfg_.think_max));
}

uint64_t Agent::unique_value() {
  ++counter_;
  return (uint64_t(0xA0 + index_) << 56) | (counter_ << 8) | uint64_t(rng_.below(256));
}

uint64_t Agent::pick_line(bool write) {
  if (!cfg_.hot_lines.empty() && rng_.chance(cfg_.conflict))
    return cfg_.hot_lines[rng_.below(cfg_.hot_lines.size())];
  if (!write && !cfg_.read_lines.empty() && rng_.chance(0.2))
    return cfg_.read_lines[rng_.below(cfg_.read_lines.size())];
  if (!cfg_.shared_lines.empty() && rng_.chance(0.7))
    return cfg_.shared_lines[rng_.below(cfg_.shared_lines.size())];
  return (cfg_.private_base >> kOffsetBits) + rng_.below(32);
}

void Agent::new_work(uint64_t cycle) {
  work_.clear();
  tx_ = !rng_.chance(cfg_.plain_p);
  int n = tx_ ? rng_.range(cfg_.tx_min, cfg_.tx_max) : 1;
  constrained_ = tx_ && rng_.chance(cfg_.constrained_p);
  for (int i = 0; i < n; ++i) {
    Access a;
    a.write = rng_.chance(cfg_.write_p);
    uint64_t line = pick_line(a.write);
    a.waddr = (line << kOffsetBits) + 8 * rng_.below(kLineWords);
    a.mask = rng_.chance(0.7) ? 0xff : uint8_t(1u << rng_.below(8));
    work_.push_back(a);
  }
  attempts_ = 0;
  begin_attempt(cycle);
}

void Agent::begin_attempt(uint64_t cycle) {
  pc_ = 0;
  rset_.clear();
  wset_.clear();
  backup_.clear();
  written_words_.clear();
  reads_.clear();
  writes_.clear();
  ++attempts_;
  if (constrained_ && consec_aborts_ >= kEscalateAborts && !holding_token_) {
    state_ = TOKEN_WAIT;
    home_.agent_request(index_, REQ_TOKEN_ACQ, 0, cycle);
    return;
  }
  state_ = RUN;
}

void Agent::release_token(uint64_t cycle) {
  if (!holding_token_) return;
  holding_token_ = false;
  window_open_ = false;
  home_.agent_request(index_, REQ_TOKEN_REL, 0, cycle);
}

void Agent::abort(uint64_t cycle) {
  STV_INFO(cycle, "agent %d abort", index_);
  for (uint64_t line : wset_) {
    auto it = cache_.find(line);
    if (it != cache_.end()) it->second.data = backup_[line];
  }
  ++stats_.aborts;
  if (holding_token_) ++stats_.escalated_aborts;
  if (constrained_) ++consec_aborts_;
  release_token(cycle);
  rset_.clear();
  wset_.clear();
  // Requester-wins can livelock unconstrained transactions: back off
  // exponentially, and give up once the agent has been told to stop.
  if (stopping_) {
    state_ = IDLE;
    return;
  }
  state_ = BACKOFF;
  int shift = attempts_ < 6 ? attempts_ : 6;
  next_time_ = cycle + (uint64_t(rng_.range(cfg_.backoff_min, cfg_.backoff_max)) << shift);
}

void Agent::commit(uint64_t cycle) {
  STV_INFO(cycle, "agent %d commit", index_);
  std::string why;
  if (!serial_.commit(writer_, cycle, reads_, writes_, why))
    STV_FAIL(cycle, "serializability: agent %d: %s", index_, why.c_str());
  if (tx_) {
    ++stats_.commits;
    if (holding_token_) {
      ++stats_.escalated_commits;
      if (attempts_ > stats_.max_attempts_escalated) stats_.max_attempts_escalated = attempts_;
    }
    if (constrained_) consec_aborts_ = 0;
  } else {
    ++stats_.plain_ops;
  }
  release_token(cycle);
  rset_.clear();
  wset_.clear();
  state_ = IDLE;
  next_time_ = cycle + uint64_t(rng_.range(cfg_.think_min, cfg_.think_max));
}

void Agent::step(uint64_t cycle) {
  if (holding_token_ && home_.token_holder() != index_ && !token_fault_reported_) {
    STV_FAIL(cycle, "token: agent %d runs escalated while the home node records agent %d as holder", index_,
             home_.token_holder());
    token_fault_reported_ = true;
  }

  switch (state_) {
    case IDLE:
      if (outstanding_ || cycle < next_time_) return;
      if (!cache_.empty() && rng_.chance(cfg_.evict_p * 10)) {
        auto it = cache_.begin();
        std::advance(it, long(rng_.below(cache_.size())));
        if (it->second.dirty) home_.agent_writeback(index_, REQ_WB_FULL, it->first, it->second.data, cycle);
        cache_.erase(it);
      }
      if (stopping_) return;
      new_work(cycle);
      return;
    case TOKEN_WAIT:
    case WAIT_LINE:
      return;
    case BACKOFF:
      if (outstanding_ || cycle < next_time_) return;
      begin_attempt(cycle);
      return;
    case RUN:
      break;
  }
  if (cycle < next_time_ || outstanding_) return;
  if (pc_ == work_.size()) {
    commit(cycle);
    return;
  }

  Access& a = work_[pc_];
  uint64_t line = line_of(a.waddr);
  auto it = cache_.find(line);
  if (it == cache_.end() || (a.write && !it->second.excl)) {
    int op = a.write ? (it == cache_.end() ? REQ_RD_UNIQUE : REQ_UPGRADE) : REQ_RD_SHARED;
    outstanding_ = true;
    state_ = WAIT_LINE;
    home_.agent_request(index_, op, line, cycle);
    return;
  }

  CacheLine& cl = it->second;
  int w = int((a.waddr >> 3) & 7);
  if (a.write) {
    a.value = unique_value();
    if (tx_ && !wset_.count(line)) {
      backup_[line] = cl.data;
      wset_.insert(line);
    }
    cl.data.word[w] = merge_bytes(cl.data.word[w], a.value, a.mask);
    cl.dirty = true;
    STV_INFO(cycle, "agent %d %s write 0x%llx = 0x%016llx", index_, tx_ ? "tx" : "plain",
             (unsigned long long)a.waddr, (unsigned long long)cl.data.word[w]);
    WordRef wr{a.waddr, a.mask, a.value};
    writes_.push_back(wr);
    written_words_.insert(a.waddr);
    if (tx_) serial_.note_speculative(cl.data.word[w]);
  } else {
    if (tx_) rset_.insert(line);
    if (!written_words_.count(a.waddr)) {
      WordRef rd{a.waddr, 0xff, cl.data.word[w]};
      if (tx_) {
        reads_.push_back(rd);
      } else {
        std::string why;
        if (!serial_.observe(writer_, rd, cycle, cycle, why))
          STV_FAIL(cycle, "coherence: agent %d plain read: %s", index_, why.c_str());
      }
    }
  }
  ++pc_;
  if (pc_ == work_.size()) commit(cycle);
}

std::string Agent::describe() const {
  static const char* names[] = {"IDLE", "TOKEN_WAIT", "RUN", "WAIT_LINE", "BACKOFF"};
  char buf[200];
  snprintf(buf, sizeof buf, "agent %d %s outstanding %d pc %zu/%zu token %d consecutive %d next %llu", index_,
           names[state_], outstanding_, pc_, work_.size(), holding_token_, consec_aborts_,
           (unsigned long long)next_time_);
  return buf;
}

int Agent::snoop(uint64_t line, int op, uint64_t cycle, LineData& data) {
  STV_INFO(cycle, "agent %d snoop %s line 0x%llx state %d in_r %d in_w %d", index_, op == SNP_INV ? "INV" : "SHARED",
           (unsigned long long)line, int(state_), int(rset_.count(line)), int(wset_.count(line)));
  bool tracked = state_ == RUN || state_ == WAIT_LINE;
  bool conflict = tx_ && tracked && (op == SNP_INV ? (rset_.count(line) || wset_.count(line))
                                                   : wset_.count(line) != 0);
  if (conflict) {
    if (holding_token_) {
      if (!window_open_) {
        window_open_ = true;
        window_start_ = cycle;
      }
      if (cycle < window_start_ + kRetryWindow) {
        ++stats_.retries_sent;
        return SRSP_RETRY;
      }
    }
    abort(cycle);
  }
  auto it = cache_.find(line);
  if (it == cache_.end()) return SRSP_ACK;
  int answer = SRSP_ACK;
  if (it->second.dirty) {
    data = it->second.data;
    answer = SRSP_ACK_DATA;
  }
  if (op == SNP_INV) {
    cache_.erase(it);
  } else {
    it->second.excl = false;
    it->second.dirty = false;
  }
  return answer;
}

void Agent::granted(uint64_t line, bool exclusive, const LineData& data, uint64_t cycle) {
  STV_INFO(cycle, "agent %d granted line 0x%llx excl %d word2 0x%016llx", index_, (unsigned long long)line,
           int(exclusive), (unsigned long long)data.word[2]);
  outstanding_ = false;
  CacheLine& cl = cache_[line];
  cl.excl = exclusive;
  cl.dirty = false;
  cl.data = data;
  if (state_ == WAIT_LINE) state_ = RUN;
}

void Agent::retried(uint64_t, uint64_t cycle) {
  outstanding_ = false;
  if (state_ == WAIT_LINE) {
    state_ = RUN;
    next_time_ = cycle + uint64_t(rng_.range(cfg_.backoff_min, cfg_.backoff_max));
  }
}

void Agent::token_granted(uint64_t cycle) {
  holding_token_ = true;
  window_open_ = false;
  if (state_ == TOKEN_WAIT) {
    state_ = RUN;
  } else {
    release_token(cycle);
  }
}

}  // namespace stv
