// =============================================================================
// home.cpp : home node with memory and L2, and fabric rule checks on the L1
// =============================================================================
#include "home.h"

#include <algorithm>

namespace stv {

namespace {

constexpr int kPhantom = 15;  // requester used by directed snoops
constexpr uint64_t kAckHangCycles = 40000;

bool is_read(int op) { return op == REQ_RD_SHARED || op == REQ_RD_UNIQUE || op == REQ_UPGRADE; }
bool is_wb(int op) {
  return op == REQ_WB_FULL || op == REQ_WB_KEEP_EXCL || op == REQ_WB_KEEP_SHARED;
}
uint32_t bit(int agent) { return uint32_t(1) << agent; }

void split_line(const LineData& line, Beat beats[2]) {
  for (int b = 0; b < 2; ++b) {
    for (int w = 0; w < 4; ++w) beats[b].word[w] = line.word[4 * b + w];
    beats[b].poison = uint8_t((line.poison >> (4 * b)) & 0xf);
  }
}

}  // namespace

HomeNode::HomeNode(const HomeConfig& cfg, Serial& serial, uint64_t seed)
    : cfg_(cfg), serial_(serial), rng_(seed ^ 0x4f4d45ull) {}

void HomeNode::add_client(int agent, FabricClient* client) { clients_[agent] = client; }

LineData& HomeNode::memory(uint64_t line) {
  auto it = mem_.find(line);
  if (it != mem_.end()) return it->second;
  LineData& d = mem_[line];
  for (int w = 0; w < kLineWords; ++w) d.word[w] = serial_.initial((line << kOffsetBits) + 8 * w);
  return d;
}

bool HomeNode::idle() const {
  if (!waiting_.empty() || !events_.empty() || !rsp_q_.empty() || !rdat_q_.empty()) return false;
  if (!snp_q_.empty() || !l1_snoops_.empty() || !await_ack_.empty() || !wb_pending_.empty())
    return false;
  for (const auto& kv : dir_)
    if (kv.second.busy) return false;
  return true;
}

bool HomeNode::l1_quiet() const {
  if (!rsp_q_.empty() || !rdat_q_.empty()) return false;
  if (!wb_pending_.empty() || !await_ack_.empty()) return false;
  for (const auto& r : waiting_)
    if (r.agent == kL1) return false;
  for (const auto& kv : dir_)
    if (kv.second.busy && kv.second.busy->req.agent == kL1) return false;
  return true;
}

std::string HomeNode::describe_busy() const {
  std::string out;
  char buf[200];
  for (const auto& kv : dir_) {
    if (!kv.second.busy) continue;
    const Txn& t = *kv.second.busy;
    snprintf(buf, sizeof buf, "line 0x%llx busy: agent %d %s id %d pending %d granted %d cancelled %d retry %d\n",
             (unsigned long long)kv.first, t.req.agent, req_name(t.req.op), t.req.id, t.pending, int(t.granted),
             int(t.cancelled), int(t.retry));
    out += buf;
  }
  snprintf(buf, sizeof buf, "waiting %zu, events %zu, snoops queued %zu, snoops out %zu, await ack %zu\n",
           waiting_.size(), events_.size(), snp_q_.size(), l1_snoops_.size(), await_ack_.size());
  out += buf;
  return out;
}

void HomeNode::schedule(uint64_t when, std::function<void()> fire) {
  events_.emplace(when, std::move(fire));
}

int HomeNode::latency() { return rng_.range(cfg_.latency_min, cfg_.latency_max); }

// =============================================================================
// Requests
// =============================================================================
void HomeNode::agent_request(int agent, int op, uint64_t line, uint64_t cycle) {
  Request r;
  r.agent = agent;
  r.op = op;
  r.line = line;
  r.ready = cycle + latency() / 2;
  r.data_done = true;
  waiting_.push_back(r);
}

// A model agent drops the line when it writes it back, so the home node takes
// the data at once: a snoop that reaches the agent later finds nothing.
void HomeNode::agent_writeback(int agent, int op, uint64_t line, const LineData& data,
                               uint64_t cycle) {
  Request r;
  r.agent = agent;
  r.op = op;
  r.line = line;
  r.ready = cycle;
  r.data_done = true;
  r.data = data;
  if (single_wb_agents_ & bit(agent)) ++agent_wb_open_[agent];
  if (cfg_.writeback_waits_busy && dir(line).busy) {
    waiting_.push_back(r);
    return;
  }
  writeback(r, cycle);
}

void HomeNode::send_snoop_to_l1(int op, uint64_t line, uint64_t cycle) {
  agent_request(kPhantom, op == SNP_INV ? REQ_RD_UNIQUE : REQ_RD_SHARED, line, cycle);
  waiting_.back().ready = cycle;
}

void HomeNode::process(uint64_t cycle) {
  now_ = cycle;
  while (!events_.empty() && events_.begin()->first <= cycle) {
    auto fire = std::move(events_.begin()->second);
    events_.erase(events_.begin());
    fire();
  }

  for (auto it = waiting_.begin(); it != waiting_.end();) {
    Request& r = *it;
    if (r.ready > cycle || !r.data_done) {
      ++it;
      continue;
    }
    if (r.op == REQ_TOKEN_ACQ) {
      token_request(r.agent, r.gen, cycle);
    } else if (r.op == REQ_TOKEN_REL) {
      token_release(r.agent, r.gen, cycle);
    } else if (is_wb(r.op)) {
      if (cfg_.writeback_waits_busy && dir(r.line).busy) {
        ++it;
        continue;
      }
      writeback(r, cycle);
    } else if (dir(r.line).busy) {
      ++it;
      continue;
    } else {
      start(r, cycle);
    }
    it = waiting_.erase(it);
  }

  if (!ack_hang_reported_) {
    for (const auto& kv : await_ack_) {
      if (cycle > kv.second->grant_cycle + kAckHangCycles) {
        STV_FAIL(cycle, "fabric: no COMP_ACK for id %d line 0x%llx granted at cycle %llu",
                 kv.second->req.id, (unsigned long long)kv.second->req.line,
                 (unsigned long long)kv.second->grant_cycle);
        ack_hang_reported_ = true;
      }
    }
  }
}

bool HomeNode::start(Request& r, uint64_t cycle) {
  Dir& d = dir(r.line);
  auto t = std::make_shared<Txn>();
  t->req = r;
  d.busy = t;
  t->was_sharer = (d.sharers & bit(r.agent)) || d.owner == r.agent;

  std::vector<std::pair<int, int>> targets;  // (agent, snoop op)
  if (r.op == REQ_RD_SHARED) {
    if (d.owner >= 0 && d.owner != r.agent) targets.push_back({d.owner, SNP_SHARED});
  } else {
    uint32_t holders = d.sharers;
    if (d.owner >= 0) holders |= bit(d.owner);
    holders &= ~bit(r.agent);
    for (int a = 0; a < 32; ++a)
      if (holders & bit(a)) targets.push_back({a, SNP_INV});
  }

  for (const auto& tg : targets) {
    int agent = tg.first;
    int op = tg.second;
    ++t->pending;
    if (agent == kL1) {
      L1Snoop q;
      q.snp.op = op;
      q.snp.line = r.line;
      q.txn = t;
      snp_q_.push_back(q);
    } else if (clients_.count(agent)) {
      FabricClient* c = clients_[agent];
      uint64_t line = r.line;
      schedule(cycle + uint64_t(latency() / 2), [this, c, t, agent, op, line]() {
        LineData data;
        int answer_op = c->snoop(line, op, now_, data);
        bool with_data = answer_op == SRSP_ACK_DATA;
        LineData copy = data;
        schedule(now_ + uint64_t(latency() / 2), [this, t, agent, answer_op, op, with_data, copy]() {
          snoop_answer(t, agent, answer_op, op == SNP_INV, with_data ? &copy : nullptr, now_);
        });
      });
    } else {
      // An agent without a client (the directed requester) holds no data
      schedule(cycle + 1, [this, t, agent, op]() {
        snoop_answer(t, agent, SRSP_ACK, op == SNP_INV, nullptr, now_);
      });
    }
  }
  if (r.agent == kL1 && cfg_.retry_l1 > 0 && t->pending == 0 && rng_.chance(cfg_.retry_l1)) t->retry = true;
  if (t->pending == 0) finish(t, cycle);
  return true;
}

void HomeNode::snoop_answer(const std::shared_ptr<Txn>& t, int agent, int op, bool snp_inv,
                            const LineData* data, uint64_t cycle) {
  --t->pending;
  if (op == SRSP_RETRY) {
    t->retry = true;
  } else {
    if (snp_inv)
      t->invalidated |= bit(agent);
    else
      t->downgraded |= bit(agent);
    if (data) {
      t->have_data = true;
      t->data = *data;
      memory(t->req.line) = *data;
    }
  }
  if (t->pending == 0) finish(t, cycle);
}

void HomeNode::finish(const std::shared_ptr<Txn>& t, uint64_t cycle) {
  const Request& r = t->req;
  Dir& d = dir(r.line);

  for (int a = 0; a < 32; ++a) {
    if (t->invalidated & bit(a)) {
      if (d.owner == a) d.owner = -1;
      d.sharers &= ~bit(a);
    }
    if (t->downgraded & bit(a)) {
      if (d.owner == a) d.owner = -1;
      d.sharers |= bit(a);
    }
  }

  // A writeback taken while busy: newer snoop data wins
  if (d.have_wb) {
    if (!t->have_data) memory(r.line) = d.wb_data;
    if (d.wb_op == REQ_WB_FULL) {
      if (d.owner == d.wb_agent) d.owner = -1;
      d.sharers &= ~bit(d.wb_agent);
    } else if (d.wb_op == REQ_WB_KEEP_SHARED && d.owner == d.wb_agent) {
      d.owner = -1;
      d.sharers |= bit(d.wb_agent);
    }
    d.have_wb = false;
  }

  if (t->retry) {
    ++stats_.retries_to_requesters;
    d.busy.reset();
    // The directed requester keeps asking, as a real requester would
    if (!clients_.count(r.agent) && r.agent != kL1) {
      Request again = r;
      again.ready = cycle + 64;
      waiting_.push_back(again);
      return;
    }
    if (!t->cancelled) answer(r.agent, r.id, r.gen, r.line, RSP_RETRY, false, false, LineData(), cycle);
    if (r.agent == kL1) await_ack_.erase(r.line);
    return;
  }
  if (t->cancelled) {
    d.busy.reset();
    return;
  }

  bool exclusive = true;
  bool with_data = true;
  if (r.op == REQ_RD_SHARED) {
    uint32_t others = d.sharers & ~bit(r.agent);
    if (d.owner >= 0 && d.owner != r.agent) others |= bit(d.owner);
    exclusive = others == 0 && cfg_.grant_e_alone;
    if (exclusive) {
      d.owner = r.agent;
      d.sharers &= ~bit(r.agent);
    } else {
      if (d.owner == r.agent) d.owner = -1;
      d.sharers |= bit(r.agent);
    }
  } else {
    with_data = !(r.op == REQ_UPGRADE && t->was_sharer);
    d.owner = r.agent;
    d.sharers = 0;
  }
  ++stats_.fills;
  if (on_grant) on_grant(cycle, r.agent, r.line, exclusive);
  t->granted = true;
  t->grant_cycle = cycle;
  LineData data = memory(r.line);
  if (r.agent == kL1) {
    await_ack_[r.line] = t;
    answer(r.agent, r.id, r.gen, r.line, RSP_GRANT_E, with_data, exclusive, data, cycle);
  } else {
    answer(r.agent, r.id, r.gen, r.line, RSP_GRANT_E, true, exclusive, data, cycle);
  }
}

void HomeNode::writeback(Request& r, uint64_t cycle) {
  Dir& d = dir(r.line);
  bool holder = d.owner == r.agent || (d.sharers & bit(r.agent));
  if (d.busy) {
    if (d.owner == r.agent) {
      d.have_wb = true;
      d.wb_agent = r.agent;
      d.wb_op = r.op;
      d.wb_data = r.data;
    }
  } else if (d.owner == r.agent) {
    memory(r.line) = r.data;
    if (r.op == REQ_WB_FULL) {
      d.owner = -1;
    } else if (r.op == REQ_WB_KEEP_SHARED) {
      d.owner = -1;
      d.sharers |= bit(r.agent);
    }
  } else if (holder && r.op == REQ_WB_FULL) {
    d.sharers &= ~bit(r.agent);
  }
  answer(r.agent, r.id, r.gen, r.line, RSP_COMP, false, false, LineData(), cycle);
}

void HomeNode::token_request(int agent, int gen, uint64_t cycle) {
  if (token_holder_ < 0) {
    token_holder_ = agent;
    retry_seen_ = false;
    ++stats_.tokens_granted;
    if (on_token_grant) on_token_grant(cycle, agent);
    if (agent == kL1)
      answer(kL1, kFabIdToken, gen, 0, RSP_COMP, false, false, LineData(), cycle);
    else if (clients_.count(agent))
      schedule(cycle + uint64_t(latency() / 2), [this, agent]() { clients_[agent]->token_granted(now_); });
  } else {
    token_queue_.push_back({agent, gen});
  }
}

void HomeNode::token_release(int agent, int gen, uint64_t cycle) {
  if (token_holder_ == agent) {
    token_holder_ = -1;
    if (on_token_release) on_token_release(cycle, agent);
    if (!token_queue_.empty()) {
      auto next = token_queue_.front();
      token_queue_.pop_front();
      token_request(next.first, next.second, cycle);
    }
  }
  if (agent == kL1) answer(kL1, kFabIdToken, gen, 0, RSP_COMP, false, false, LineData(), cycle);
}

void HomeNode::answer(int agent, int id, int gen, uint64_t line, int rsp_op, bool with_data,
                      bool exclusive, const LineData& data, uint64_t cycle, bool repeat) {
  uint64_t when = cycle + uint64_t(latency() / 2);
  if (agent == kL1) {
    // A repeated answer to a resend is never held back, so that both answers
    // arrive while the L1 still keeps the id for them
    if (!repeat && cfg_.late_answer > 0 && rng_.chance(cfg_.late_answer)) when += cfg_.late_cycles;
    IdState& s = ids_[id & 63];
    s.answered = true;
    s.last_op = with_data ? 16 + int(exclusive) : rsp_op;
    s.last_data = data;

    // Token answers lost or late
    int action = answer_rule ? answer_rule(id, s.req.op, repeat) : int(ANSWER_SEND);
    if (!answer_rule && id == kFabIdToken && !repeat) {
      if (s.req.op == REQ_TOKEN_REL && cfg_.token_rel_loss > 0 && rng_.chance(cfg_.token_rel_loss)) {
        action = ANSWER_LOSE;
      } else if (cfg_.token_late > 0 && rng_.chance(cfg_.token_late)) {
        // Late by less than two timeouts, so that the other answer of a
        // resent TOKEN_REL still arrives while the L1 keeps the id resting
        when += cfg_.fab_timeout + uint64_t(rng_.below(cfg_.fab_timeout / 2 + 1));
        ++stats_.token_answers_late;
      }
    }
    if (action == ANSWER_LOSE) {
      STV_INFO(cycle, "home: answer to id %d lost", id);
      if (id == kFabIdToken) ++stats_.token_answers_lost;
      return;
    }
    const bool hold = action == ANSWER_HOLD;

    HeldAnswer held;
    held.data = with_data;
    if (with_data) {
      Beat beats[2];
      split_line(data, beats);
      bool swap = rng_.chance(cfg_.beat_swap);
      for (int k = 0; k < 2; ++k) {
        int b = swap ? 1 - k : k;
        FabRdat rd;
        rd.id = id;
        rd.gen = gen;
        rd.exclusive = exclusive;
        rd.beat = b;
        rd.data = beats[b];
        if (cfg_.poison_fill > 0)
          for (int w = 0; w < 4; ++w)
            if (rng_.chance(cfg_.poison_fill)) rd.data.poison |= uint8_t(1u << w);
        uint64_t at = when + uint64_t(k) * uint64_t(rng_.range(0, 2));
        if (hold)
          held.rdat[k] = rd;
        else
          rdat_q_.emplace(at, rd);
      }
      if (hold) held_answers_[id].push_back(held);
    } else {
      FabRsp rsp;
      rsp.op = rsp_op;
      rsp.id = id;
      rsp.gen = gen;
      if (hold) {
        held.rsp = rsp;
        held_answers_[id].push_back(held);
      } else {
        rsp_q_.emplace(when, rsp);
      }
    }
    return;
  }
  if (!clients_.count(agent)) {
    const bool one_entry = (single_wb_agents_ & bit(agent)) != 0;
    if (one_entry && rsp_op == RSP_COMP) {
      schedule(when, [this, agent]() {
        if (--agent_wb_open_[agent] > 0) return;
        auto installs = std::move(agent_installs_[agent]);
        agent_installs_.erase(agent);
        for (auto& install : installs) install();
      });
      return;
    }

    // Only the directed requester's own transaction ends here, never one
    // that a writeback COMP of that requester meets on the line
    auto t = dir(line).busy;
    if (!t || t->req.agent != agent) return;
    auto complete = [this, line, t]() {
      Dir& d = dir(line);
      if (d.busy == t) d.busy.reset();
    };
    schedule(when, [this, agent, one_entry, complete]() {
      if (one_entry && agent_wb_open_[agent] > 0)
        agent_installs_[agent].push_back(complete);
      else
        complete();
    });
    return;
  }
  FabricClient* c = clients_[agent];
  if (rsp_op == RSP_RETRY) {
    schedule(when, [this, c, line]() { c->retried(line, now_); });
  } else if (rsp_op == RSP_GRANT_E) {
    auto t = dir(line).busy;
    schedule(when, [this, c, line, exclusive, data, t]() {
      c->granted(line, exclusive, data, now_);
      Dir& d = dir(line);
      if (d.busy == t) d.busy.reset();
    });
  }
}

// =============================================================================
// Directed-test holds
// =============================================================================
int HomeNode::release_answers(int id, int count) {
  auto it = held_answers_.find(id);
  if (it == held_answers_.end()) return 0;
  auto& list = it->second;
  int released = 0;
  uint64_t at = now_ + 1;
  while (!list.empty() && (count < 0 || released < count)) {
    const HeldAnswer& h = list.front();
    if (h.data) {
      rdat_q_.emplace(at++, h.rdat[0]);
      rdat_q_.emplace(at++, h.rdat[1]);
    } else {
      rsp_q_.emplace(at++, h.rsp);
    }
    list.erase(list.begin());
    ++released;
  }
  if (list.empty()) held_answers_.erase(it);
  return released;
}

int HomeNode::held_answers(int id) const {
  auto it = held_answers_.find(id);
  return it == held_answers_.end() ? 0 : int(it->second.size());
}

int HomeNode::release_requests(int id) {
  auto it = held_requests_.find(id);
  if (it == held_requests_.end()) return 0;
  auto list = std::move(it->second);
  held_requests_.erase(it);
  for (const auto& r : list) l1_request(r.first, r.second, now_);
  auto beats = held_wdat_.find(id);
  if (beats != held_wdat_.end()) {
    for (const auto& w : beats->second) wb_beat(w, now_);
    held_wdat_.erase(beats);
  }
  return int(list.size());
}

int HomeNode::held_requests(int id) const {
  auto it = held_requests_.find(id);
  return it == held_requests_.end() ? 0 : int(it->second.size());
}

// =============================================================================
// L1 port
// =============================================================================
void HomeNode::credit_step(DutInputs& in, uint64_t cycle) {
  bool* pulse[3] = {&in.req_credit, &in.wdat_credit, &in.srsp_credit};
  for (int ch = 0; ch < 3; ++ch) {
    *pulse[ch] = false;
    if (l1_in_reset_ || !cleanup_done_) continue;
    if (cycle < stall_until_[ch]) continue;
    if (ch == 0 && cfg_.hold_req_credits) continue;
    if (ch == 1 && cfg_.hold_wdat_credits) continue;
    if (cfg_.credit_stall > 0 && rng_.chance(cfg_.credit_stall)) {
      stall_until_[ch] = cycle + uint64_t(rng_.range(1, cfg_.stall_max));
      continue;
    }
    if (credits_to_return_[ch] > 0) {
      --credits_to_return_[ch];
      ++l1_credits_[ch];
      *pulse[ch] = true;
    }
  }
}

void HomeNode::drive(DutInputs& in, uint64_t cycle) {
  process(cycle);
  credit_step(in, cycle);

  in.snp_valid = false;
  if (!l1_in_reset_ && !snp_q_.empty() && snp_credits_ > 0) {
    L1Snoop s = snp_q_.front();
    snp_q_.pop_front();
    int id = next_snoop_id_;
    for (int tries = 0; tries < 64 && l1_snoops_.count(id); ++tries) id = (id + 1) & 63;
    next_snoop_id_ = (id + 1) & 63;
    s.snp.id = id;
    s.sent = cycle;
    FabSnp snp = s.snp;
    l1_snoops_[id] = s;
    --snp_credits_;
    ++snp_in_queue_;
    ++stats_.snoops_to_l1;
    in.snp_valid = true;
    in.snp = snp;
    STV_INFO(cycle, "home: SNP %s id %d line 0x%llx", snp.op ? "INV" : "SHARED", snp.id, (unsigned long long)snp.line);
    if (on_snoop_sent) on_snoop_sent(cycle, snp);
  }

  in.rsp_valid = false;
  if (!rsp_q_.empty() && rsp_q_.begin()->first <= cycle) {
    in.rsp_valid = true;
    in.rsp = rsp_q_.begin()->second;
    rsp_q_.erase(rsp_q_.begin());
    STV_INFO(cycle, "home: RSP op %d id %d gen %d", in.rsp.op, in.rsp.id, in.rsp.gen);
    IdState& s = ids_[in.rsp.id & 63];
    s.delivered = true;
    ++s.answers_seen;
    // The 32-cycle wait runs from the RSP_RETRY the L1 takes. The other
    // answer of a resent request is dropped and may end the id's rest just
    // before the request is issued again, so it starts no wait.
    const bool taken = !s.first_answer;
    if (taken) took_answer(s, in.rsp.gen, cycle);
    if (in.rsp.op == RSP_RETRY && taken) retry_at_[in.rsp.id & 63] = cycle;
  }
  in.rdat_valid = false;
  if (!rdat_q_.empty() && rdat_q_.begin()->first <= cycle) {
    in.rdat_valid = true;
    in.rdat = rdat_q_.begin()->second;
    rdat_q_.erase(rdat_q_.begin());
    STV_INFO(cycle, "home: RDAT id %d gen %d beat %d excl %d", in.rdat.id, in.rdat.gen, in.rdat.beat,
             int(in.rdat.exclusive));
    IdState& s = ids_[in.rdat.id & 63];
    if (!s.first_answer) took_answer(s, in.rdat.gen, cycle);
    if (++s.beats_seen % 2 == 0) {
      s.delivered = true;
      ++s.answers_seen;
    }
  }
}

// A resent id goes on with the generation of the answer it took
void HomeNode::took_answer(IdState& s, int gen, uint64_t cycle) {
  s.first_answer = cycle;
  if (s.active && (s.resent || gen == s.req.gen)) last_gen_[s.req.id & 63] = gen;
}

void HomeNode::l1_reset_cleanup(uint64_t cycle) {
  // The L1 keeps no lines: dirty data it held is lost, so the serial image
  // falls back to memory before its snoops are completed below.
  for (auto& kv : dir_) {
    Dir& d = kv.second;
    if (d.owner == kL1) {
      // A whole writeback taken while another agent's request held the
      // line is not cancelled, and it reaches memory when that request's
      // snoop of the L1 completes below
      const bool kept_wb = d.have_wb && d.wb_agent == kL1 && d.busy && d.busy->req.agent != kL1 &&
                           !d.busy->have_data;
      const LineData& m = kept_wb ? d.wb_data : memory(kv.first);
      for (int w = 0; w < kLineWords; ++w)
        serial_.revert((kv.first << kOffsetBits) + 8 * w, m.word[w], cycle);
      d.owner = -1;
    }
    d.sharers &= ~1u;
  }

  for (auto it = waiting_.begin(); it != waiting_.end();) {
    if (it->agent == kL1)
      it = waiting_.erase(it);
    else
      ++it;
  }
  wb_pending_.clear();
  rsp_q_.clear();
  rdat_q_.clear();
  held_answers_.clear();
  held_requests_.clear();
  held_wdat_.clear();

  auto snoops = l1_snoops_;
  l1_snoops_.clear();
  for (auto& q : snp_q_) snoops[-1 - int(snoops.size())] = q;
  snp_q_.clear();
  // Every snoop still open, including one answered ACK_DATA whose data has
  // not arrived, completes as ACK without data
  for (auto& kv : snoops) {
    if (kv.second.txn)
      snoop_answer(kv.second.txn, kL1, SRSP_ACK, kv.second.snp.op == SNP_INV, nullptr, cycle);
  }
  for (auto& kv : dir_) {
    auto t = kv.second.busy;
    if (t && t->req.agent == kL1) {
      t->cancelled = true;
      if (t->pending == 0) kv.second.busy.reset();
    }
  }
  await_ack_.clear();

  if (token_holder_ == kL1) token_release(kL1, 0, cycle);
  for (auto it = token_queue_.begin(); it != token_queue_.end();) {
    if (it->first == kL1)
      it = token_queue_.erase(it);
    else
      ++it;
  }
  rsp_q_.clear();

  for (auto& s : ids_) s = IdState();
  for (int i = 0; i < 64; ++i) {
    last_gen_[i] = 0;
    retry_at_[i] = 0;
    srsp_cycle_[i] = 0;
    last_req_cycle_[i] = 0;
  }
  for (int ch = 0; ch < 3; ++ch) l1_credits_[ch] = 0;
  credits_to_return_[0] = cfg_.req_credits;
  credits_to_return_[1] = cfg_.wdat_credits;
  credits_to_return_[2] = cfg_.srsp_credits;
  snp_credits_ = 0;
  snp_in_queue_ = 0;
  retry_seen_ = false;
  ack_hang_reported_ = false;
  cleanup_done_ = true;
  if (on_l1_reset) on_l1_reset(cycle);
}

void HomeNode::l1_request(const FabReq& q, uint64_t sent, uint64_t cycle) {
  IdState& s = ids_[q.id & 63];
  if (q.resend) {
    ++stats_.resends;
    if (s.mute) {
      // Held back like its original
    } else if (s.active && !s.answered) {
      // The original is still being processed: drop the resend
    } else if (s.active && s.answered && q.op != REQ_COMP_ACK) {
      if (s.last_op >= 16) {
        answer(kL1, q.id, q.gen, s.line, RSP_GRANT_E, true, s.last_op == 17, s.last_data, cycle, true);
      } else {
        answer(kL1, q.id, q.gen, s.line, s.last_op, false, false, LineData(), cycle, true);
      }
    }
  } else if (q.op == REQ_COMP_ACK) {
    auto it = await_ack_.find(q.line);
    if (it != await_ack_.end()) {
      Dir& d = dir(it->second->req.line);
      if (d.busy == it->second) d.busy.reset();
      await_ack_.erase(it);
    }
  } else {
    s = IdState();
    s.active = true;
    s.req = q;
    s.sent = sent;
    s.line = q.line;
    last_req_cycle_[q.id & 63] = sent;
    Request r;
    r.agent = kL1;
    r.op = q.op;
    r.id = q.id;
    r.gen = q.gen;
    r.line = q.line;
    r.ready = cycle + uint64_t(latency() / 2);
    r.sent = sent;
    if (is_read(q.op) && cfg_.mute_l1_reads > 0) {
      // Never answered: the L1 must time out twice and fail the request
      --cfg_.mute_l1_reads;
      s.mute = true;
      s.answered = true;
    } else if (is_wb(q.op)) {
      r.data_done = false;
      wb_pending_[q.id] = r;
    } else {
      r.data_done = true;
      waiting_.push_back(r);
    }
  }
}

void HomeNode::wb_beat(const FabWdat& w, uint64_t cycle) {
  auto it = wb_pending_.find(w.id);
  if (it == wb_pending_.end()) return;
  Request& r = it->second;
  for (int i = 0; i < 4; ++i) r.data.word[4 * w.beat + i] = w.data.word[i];
  r.data.poison |= uint8_t(w.data.poison << (4 * w.beat));
  if (++r.beats == 2) {
    r.data_done = true;
    r.ready = std::max(r.ready, cycle + 1);
    waiting_.push_back(r);
    wb_pending_.erase(it);
  }
}

void HomeNode::observe(const DutOutputs& out, uint64_t cycle) {
  if (out.fab_reset) {
    if (!l1_in_reset_ || !cleanup_done_) {
      l1_in_reset_ = true;
      cleanup_done_ = false;
      l1_reset_cleanup(cycle);
    }
    if (out.req_valid || out.wdat_valid || out.srsp_valid)
      STV_FAIL(cycle, "fabric: transfer while fab_reset_o is high");
    if (out.snp_credit) STV_FAIL(cycle, "fabric: snoop credit returned while fab_reset_o is high");
    return;
  }
  if (l1_in_reset_) {
    reset_fall_ = cycle;
    wdat_open_id_ = -1;
  }
  l1_in_reset_ = false;

  // Token exclusivity
  if (l1_escalated && !token_fault_reported_ && l1_escalated() && token_holder_ != kL1) {
    STV_FAIL(cycle, "token: an L1 thread runs an escalated transaction while %s holds the token",
             token_holder_ < 0 ? "nobody" : "another agent");
    token_fault_reported_ = true;
  }

  // Snoop credits: one in each of the first four cycles out of reset
  if (cycle < reset_fall_ + uint64_t(kSnoopQueueDepth) && !out.snp_credit)
    STV_FAIL(cycle, "fabric: fab_snp_credit_o low in cycle %llu after fab_reset_o fell, four credits expected",
             (unsigned long long)(cycle - reset_fall_));
  if (out.snp_credit) {
    if (snp_in_queue_ > 0) --snp_in_queue_;
    ++snp_credits_;
    if (snp_credits_ + snp_in_queue_ > kSnoopQueueDepth)
      STV_FAIL(cycle, "fabric: L1 returned more than %d snoop credits", kSnoopQueueDepth);
  }

  // Requests
  if (out.req_valid) {
    if (l1_credits_[0] <= 0) STV_FAIL(cycle, "fabric: REQ sent without a credit");
    --l1_credits_[0];
    ++credits_to_return_[0];
    const FabReq& q = out.req;
    if (q.op >= 0 && q.op <= 8) ++stats_.l1_reqs[q.op];
    STV_INFO(cycle, "home: REQ %s id %d gen %d resend %d line 0x%llx", req_name(q.op), q.id, q.gen, q.resend,
             (unsigned long long)q.line);
    check_l1_request(q, cycle);
    if (on_l1_request) on_l1_request(cycle, q);
    if (q.op == REQ_TOKEN_REL && q.resend) ++stats_.token_resends;
    auto held = held_requests_.find(q.id);
    if ((held != held_requests_.end() && !held->second.empty()) || (hold_request && hold_request(q))) {
      STV_INFO(cycle, "home: REQ id %d held in the fabric", q.id);
      held_requests_[q.id].push_back({q, cycle});
    } else {
      l1_request(q, cycle, cycle);
    }
  }

  // Write data
  if (out.wdat_valid) {
    if (l1_credits_[1] <= 0) STV_FAIL(cycle, "fabric: WDAT beat sent without a credit");
    --l1_credits_[1];
    ++credits_to_return_[1];
    STV_INFO(cycle, "home: WDAT snoop %d id %d beat %d poison 0x%x", out.wdat.snoop, out.wdat.id, out.wdat.beat,
             out.wdat.data.poison);
    check_l1_wdat(out.wdat, cycle);
    const FabWdat& w = out.wdat;
    if (w.data.poison) ++stats_.poisoned_beats;
    if (w.snoop) {
      auto it = l1_snoops_.find(w.id);
      if (it != l1_snoops_.end() && it->second.op == SRSP_ACK_DATA) {
        L1Snoop& s = it->second;
        for (int i = 0; i < 4; ++i) s.data.word[4 * w.beat + i] = w.data.word[i];
        s.data.poison |= uint8_t(w.data.poison << (4 * w.beat));
        if (++s.beats == 2) {
          auto txn = s.txn;
          LineData data = s.data;
          bool inv = s.snp.op == SNP_INV;
          l1_snoops_.erase(it);
          if (txn) snoop_answer(txn, kL1, SRSP_ACK_DATA, inv, &data, cycle);
        }
      }
    } else if (held_requests(w.id) > 0) {
      held_wdat_[w.id].push_back(w);
    } else {
      wb_beat(w, cycle);
    }
  }

  // Snoop responses
  if (out.srsp_valid) {
    if (l1_credits_[2] <= 0) STV_FAIL(cycle, "fabric: SRSP sent without a credit");
    --l1_credits_[2];
    ++credits_to_return_[2];
    STV_INFO(cycle, "home: SRSP op %d id %d", out.srsp.op, out.srsp.id);
    check_l1_srsp(out.srsp, cycle);
    srsp_cycle_[out.srsp.id & 63] = cycle;
    auto it = l1_snoops_.find(out.srsp.id);
    if (it != l1_snoops_.end() && !it->second.answered) {
      L1Snoop& s = it->second;
      s.answered = true;
      s.op = out.srsp.op;
      if (out.srsp.op >= 0 && out.srsp.op < 3) ++stats_.srsp[out.srsp.op];
      if (on_snoop_answered) on_snoop_answered(cycle, s.snp, out.srsp.op);
      if (out.srsp.op != SRSP_ACK_DATA) {
        auto txn = s.txn;
        bool inv = s.snp.op == SNP_INV;
        int op = out.srsp.op;
        l1_snoops_.erase(it);
        if (txn) snoop_answer(txn, kL1, op, inv, nullptr, cycle);
      }
    }
  }
}

// =============================================================================
// Rules the L1 must follow on the fabric
// =============================================================================
void HomeNode::check_l1_request(const FabReq& q, uint64_t cycle) {
  if (q.op > REQ_COMP_ACK) {
    STV_FAIL(cycle, "fabric: REQ opcode %d is not defined", q.op);
    return;
  }
  bool id_ok = true;
  if (is_read(q.op) || q.op == REQ_COMP_ACK) id_ok = q.id >= 0 && q.id < kMshrs;
  if (is_wb(q.op)) id_ok = q.id >= kFabIdWbBase && q.id < kFabIdWbBase + kWbEntries;
  if (q.op == REQ_TOKEN_ACQ || q.op == REQ_TOKEN_REL) id_ok = q.id == kFabIdToken;
  if (!id_ok) STV_FAIL(cycle, "fabric: %s with id %d is out of its range", req_name(q.op), q.id);

  const IdState& s = ids_[q.id & 63];
  if (q.resend) {
    if (q.op == REQ_TOKEN_ACQ || q.op == REQ_COMP_ACK)
      STV_FAIL(cycle, "fabric: %s was resent, but it has no timer", req_name(q.op));
    else if (!s.active || s.req.op != q.op || s.line != q.line)
      STV_FAIL(cycle, "fabric: resend of id %d does not match its original", q.id);
    else if (s.req.gen == q.gen)
      STV_FAIL(cycle, "fabric: resend of id %d kept generation %d", q.id, q.gen);
    else if (cfg_.fab_timeout == 0)
      STV_FAIL(cycle, "fabric: resend of id %d with the timers disabled", q.id);
    else if (cycle < s.sent + cfg_.fab_timeout + 3)
      STV_FAIL(cycle, "fabric: id %d resent %llu cycles after it was sent, FAB_TIMEOUT + 3 is %llu", q.id,
               (unsigned long long)(cycle - s.sent), (unsigned long long)(cfg_.fab_timeout + 3));
    else if (s.first_answer && s.first_answer <= s.sent + cfg_.fab_timeout)
      STV_FAIL(cycle, "fabric: id %d resent although its answer arrived in cycle %llu", q.id,
               (unsigned long long)s.first_answer);
    ids_[q.id & 63].resent = cycle;
    if (!s.first_answer) last_gen_[q.id & 63] = q.gen;
    return;
  }
  if (q.op == REQ_COMP_ACK) {
    auto it = await_ack_.find(q.line);
    if (it == await_ack_.end()) {
      STV_FAIL(cycle, "fabric: COMP_ACK for line 0x%llx without a grant waiting for it", (unsigned long long)q.line);
    } else if (it->second->req.id != q.id) {
      STV_FAIL(cycle, "fabric: COMP_ACK for line 0x%llx carries id %d, the grant was for id %d",
               (unsigned long long)q.line, q.id, it->second->req.id);
    } else if (!it->second->granted || cycle <= it->second->grant_cycle) {
      STV_FAIL(cycle, "fabric: COMP_ACK for line 0x%llx before its grant arrived", (unsigned long long)q.line);
    }
    return;
  }
  if (q.gen != last_gen_[q.id & 63])
    STV_FAIL(cycle, "fabric: new %s on id %d with generation %d, the id last used %d", req_name(q.op), q.id, q.gen,
             last_gen_[q.id & 63]);
  if (is_read(q.op) && retry_at_[q.id & 63] && s.active && s.line == q.line &&
      cycle < retry_at_[q.id & 63] + 32)
    STV_FAIL(cycle, "fabric: id %d issued again %llu cycles after RSP_RETRY, 32 expected", q.id,
             (unsigned long long)(cycle - retry_at_[q.id & 63]));
  // A request whose resend has timed out has failed, so its id is free
  const bool failed = s.resent && cfg_.fab_timeout && cycle >= s.resent + cfg_.fab_timeout;
  if (s.active && !s.delivered && !s.mute && !failed && q.op != REQ_TOKEN_REL)
    STV_FAIL(cycle, "fabric: id %d reused while its %s is outstanding", q.id, req_name(s.req.op));

  // Rest after a resend
  if (s.active && s.resent && s.first_answer && s.answers_seen < 2 &&
      cycle < std::max(s.first_answer, s.resent) + cfg_.fab_timeout)
    STV_FAIL(cycle, "fabric: id %d reused while it rests after the resend of its %s (answer in cycle %llu, "
             "resend in cycle %llu, other answer not yet arrived)",
             q.id, req_name(s.req.op), (unsigned long long)s.first_answer, (unsigned long long)s.resent);
  if (is_read(q.op)) {
    for (int j = 0; j < kMshrs; ++j) {
      if (j != q.id && ids_[j].active && !ids_[j].delivered && ids_[j].line == q.line &&
          is_read(ids_[j].req.op))
        STV_FAIL(cycle, "fabric: second MSHR request for line 0x%llx (ids %d and %d)",
                 (unsigned long long)q.line, j, q.id);
    }
  }
  if (is_wb(q.op)) {
    for (int j = kFabIdWbBase; j < kFabIdWbBase + kWbEntries; ++j) {
      if (j != q.id && ids_[j].active && !ids_[j].delivered && ids_[j].line == q.line)
        STV_FAIL(cycle, "fabric: second writeback in flight for line 0x%llx",
                 (unsigned long long)q.line);
    }
  }
}

void HomeNode::check_l1_wdat(const FabWdat& w, uint64_t cycle) {
  if (wdat_open_id_ >= 0) {
    if (w.id != wdat_open_id_ || w.snoop != wdat_open_snoop_ || w.beat != 1)
      STV_FAIL(cycle, "fabric: WDAT beat 1 of %s id %d did not follow its beat 0", wdat_open_snoop_ ? "snoop" : "writeback",
               wdat_open_id_);
    wdat_open_id_ = -1;
  } else if (w.beat == 0) {
    wdat_open_id_ = w.id;
    wdat_open_snoop_ = w.snoop;
  }
  if (w.snoop && srsp_cycle_[w.id & 63] >= cycle && w.beat == 0)
    STV_FAIL(cycle, "fabric: snoop data for id %d in the cycle of its SRSP", w.id);
  if (!w.snoop && last_req_cycle_[w.id & 63] >= cycle && w.beat == 0)
    STV_FAIL(cycle, "fabric: writeback data for id %d in the cycle of its REQ", w.id);
  if (w.snoop) {
    auto it = l1_snoops_.find(w.id);
    if (it == l1_snoops_.end() || !it->second.answered || it->second.op != SRSP_ACK_DATA) {
      STV_FAIL(cycle, "fabric: snoop data for id %d without an SRSP ACK_DATA", w.id);
      return;
    }
    if (w.beat != it->second.beats) STV_FAIL(cycle, "fabric: snoop data beat %d out of order", w.beat);
  } else {
    auto it = wb_pending_.find(w.id);
    auto held = held_requests_.find(w.id);
    if (held != held_requests_.end() && !held->second.empty()) {
      int beats = held_wdat_.count(w.id) ? int(held_wdat_[w.id].size()) : 0;
      if (w.beat != beats) STV_FAIL(cycle, "fabric: writeback data beat %d out of order", w.beat);
    } else if (it == wb_pending_.end()) {
      STV_FAIL(cycle, "fabric: writeback data for id %d without its REQ", w.id);
      return;
    } else if (w.beat != it->second.beats) {
      STV_FAIL(cycle, "fabric: writeback data beat %d out of order", w.beat);
    }
  }
  uint64_t line = 0;
  uint64_t fixed = ~uint64_t(0);
  if (w.snoop) {
    line = l1_snoops_[w.id].snp.line;
  } else if (held_requests(w.id) > 0) {
    line = held_requests_[w.id].back().first.line;
  } else {
    line = wb_pending_[w.id].line;
    fixed = wb_pending_[w.id].sent;
  }
  for (int i = 0; i < 4; ++i) {
    if ((w.data.poison >> i) & 1) continue;
    uint64_t waddr = (line << kOffsetBits) + 8 * (4 * w.beat + i);
    std::string why;
    if (!serial_.check_outgoing(waddr, w.data.word[i], cycle, why, fixed))
      STV_FAIL(cycle, "fabric: %s data: %s", w.snoop ? "snoop" : "writeback", why.c_str());
  }
}

void HomeNode::check_l1_srsp(const FabSrsp& s, uint64_t cycle) {
  auto it = l1_snoops_.find(s.id);
  if (it == l1_snoops_.end() || it->second.answered) {
    STV_FAIL(cycle, "fabric: SRSP for snoop id %d that is not outstanding", s.id);
    return;
  }
  if (s.op > SRSP_RETRY) STV_FAIL(cycle, "fabric: SRSP opcode %d is not defined", s.op);
  if (s.op == SRSP_RETRY) {
    if (token_holder_ != kL1) STV_FAIL(cycle, "fabric: SRSP RETRY while the L1 holds no token");
    if (!retry_seen_) {
      retry_seen_ = true;
      first_retry_ = cycle;
    } else if (cycle > first_retry_ + kRetryWindow + 16) {
      STV_FAIL(cycle, "fabric: RETRY %llu cycles after the first one of this escalation",
               (unsigned long long)(cycle - first_retry_));
    }
  }
}

void HomeNode::final_checks(uint64_t cycle) {
  for (const auto& kv : l1_snoops_) {
    if (kv.first >= 0 && !kv.second.answered && cycle > kv.second.sent + 20000)
      STV_FAIL(cycle, "fabric: snoop id %d for line 0x%llx sent at cycle %llu was never answered",
               kv.first, (unsigned long long)kv.second.snp.line,
               (unsigned long long)kv.second.sent);
  }
}

}  // namespace stv
