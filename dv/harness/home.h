// =============================================================================
// home.h : home node with memory and L2, and fabric rule checks on the L1
// =============================================================================
#pragma once

#include <deque>
#include <functional>
#include <list>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "common.h"
#include "dut.h"
#include "serial.h"

namespace stv {

constexpr int kL1 = 0;  // agent number of the cache under test

// A transaction-level cache on the fabric (implemented by Agent)
class FabricClient {
 public:
  virtual ~FabricClient() {}
  virtual int snoop(uint64_t line, int op, uint64_t cycle, LineData& data) = 0;
  virtual void granted(uint64_t line, bool exclusive, const LineData& data, uint64_t cycle) = 0;
  virtual void retried(uint64_t line, uint64_t cycle) = 0;
  virtual void token_granted(uint64_t cycle) = 0;
};

struct HomeConfig {
  int req_credits = 4;
  int wdat_credits = 4;
  int srsp_credits = 4;
  int latency_min = 10;
  int latency_max = 60;
  double credit_stall = 0.0;  // chance per cycle that a channel stalls its credits
  int stall_max = 200;
  double late_answer = 0.0;     // chance that an answer to the L1 is held back
  uint64_t late_cycles = 0;     // how long it is held back
  double poison_fill = 0.0;     // chance per fill word of poison on RDAT
  bool grant_e_alone = true;    // RD_SHARED with no other holder gets GRANT_E
  double beat_swap = 0.3;       // chance that RDAT beat 1 leads beat 0
  double retry_l1 = 0.0;        // chance that an L1 read is answered RSP_RETRY
  int mute_l1_reads = 0;        // next L1 reads that get no answer at all, resend included
  uint64_t fab_timeout = 0x1000;  // FAB_TIMEOUT as programmed in the L1
  double token_rel_loss = 0.0;    // chance that the COMP to an L1 TOKEN_REL is lost
  double token_late = 0.0;        // chance that the COMP to an L1 TOKEN_ACQ or TOKEN_REL is held past FAB_TIMEOUT
  // A writeback to a busy line waits for the line instead of taking COMP at
  // once. No test sets it. A scratch copy sets it to take out rule H6 and
  // show that the crossed writeback test then fails.
  bool writeback_waits_busy = false;
  // No REQ credit is returned to the L1 while set, so a timeout resend can be
  // kept from leaving
  bool hold_req_credits = false;
  // No WDAT credit is returned to the L1 while set, so writeback beats can be
  // kept from leaving once the L1 has spent the credits it holds
  bool hold_wdat_credits = false;
};

// What a directed test does with one answer to the L1
enum AnswerAction { ANSWER_SEND, ANSWER_HOLD, ANSWER_LOSE };

struct HomeStats {
  uint64_t l1_reqs[9] = {0, 0, 0, 0, 0, 0, 0, 0, 0};
  uint64_t snoops_to_l1 = 0;
  uint64_t srsp[3] = {0, 0, 0};
  uint64_t retries_to_requesters = 0;
  uint64_t resends = 0;
  uint64_t tokens_granted = 0;
  uint64_t fills = 0;
  uint64_t poisoned_beats = 0;  // WDAT beats from the L1 with a poison bit set
  uint64_t token_answers_lost = 0;
  uint64_t token_answers_late = 0;
  uint64_t token_resends = 0;
};

class HomeNode {
 public:
  HomeNode(const HomeConfig& cfg, Serial& serial, uint64_t seed);

  void add_client(int agent, FabricClient* client);
  HomeConfig& config() { return cfg_; }

  // L1 port, once per cycle: drive before the edge, observe the sampled outputs
  void drive(DutInputs& in, uint64_t cycle);
  void observe(const DutOutputs& out, uint64_t cycle);

  // Requests from model agents
  void agent_request(int agent, int op, uint64_t line, uint64_t cycle);
  void agent_writeback(int agent, int op, uint64_t line, const LineData& data, uint64_t cycle);
  // The directed requester acts as a cache with one writeback entry: a grant
  // to it completes only once the COMP of its own writeback has arrived
  void single_writeback_entry(int agent) { single_wb_agents_ |= uint32_t(1) << agent; }

  // Directed-test hooks
  void send_snoop_to_l1(int op, uint64_t line, uint64_t cycle);  // outside any transaction
  LineData& memory(uint64_t line);
  bool idle() const;
  // No request, answer or writeback of the L1 in flight (snoops may be)
  bool l1_quiet() const;
  std::string describe_busy() const;
  int token_holder() const { return token_holder_; }
  // Credits the L1 holds on a channel (0 REQ, 1 WDAT, 2 SRSP)
  int l1_credits(int channel) const { return l1_credits_[channel]; }

  // Answers to the L1 held back or lost by a directed test. The rule sees the
  // id, the opcode of the request on that id and whether the answer repeats
  // a kept one for a resend.
  std::function<int(int id, int op, bool repeat)> answer_rule;
  int release_answers(int id, int count = -1);  // oldest first
  int held_answers(int id) const;

  // L1 requests kept in the fabric by a directed test. Every later request of
  // the same id queues behind a held one, so the order per id is kept.
  std::function<bool(const FabReq&)> hold_request;
  int release_requests(int id);
  int held_requests(int id) const;

  // Tells the home node that an L1 thread runs an escalated transaction
  std::function<bool()> l1_escalated;
  void final_checks(uint64_t cycle);
  const HomeStats& stats() const { return stats_; }

  // Observers for the reference model and monitors
  std::function<void(uint64_t, const FabSnp&)> on_snoop_sent;
  std::function<void(uint64_t, const FabSnp&, int)> on_snoop_answered;
  std::function<void(uint64_t, const FabReq&)> on_l1_request;
  std::function<void(uint64_t, int agent, uint64_t line, bool exclusive)> on_grant;
  std::function<void(uint64_t, int agent)> on_token_grant;
  std::function<void(uint64_t, int agent)> on_token_release;
  std::function<void(uint64_t)> on_l1_reset;

 private:
  struct Request {
    int agent = 0;
    int op = 0;
    int id = 0;
    int gen = 0;
    uint64_t line = 0;
    uint64_t ready = 0;  // cycle from which it may be processed
    uint64_t sent = 0;   // cycle of the L1's REQ
    bool data_done = false;
    LineData data;
    int beats = 0;
  };

  struct Txn {
    Request req;
    int pending = 0;
    bool retry = false;
    bool have_data = false;
    LineData data;
    uint32_t invalidated = 0;  // agents that acknowledged SNP_INV
    uint32_t downgraded = 0;   // agents that acknowledged SNP_SHARED
    bool granted = false;
    bool cancelled = false;
    bool was_sharer = false;
    uint64_t grant_cycle = 0;
  };

  struct Dir {
    int owner = -1;
    uint32_t sharers = 0;
    std::shared_ptr<Txn> busy;
    bool have_wb = false;   // writeback accepted while busy
    int wb_agent = -1;
    int wb_op = 0;
    LineData wb_data;
  };

  struct Event {
    uint64_t when;
    std::function<void()> fire;
  };

  struct L1Snoop {
    FabSnp snp;
    std::shared_ptr<Txn> txn;
    uint64_t sent = 0;
    bool answered = false;
    int op = -1;
    int beats = 0;
    LineData data;
  };

  struct IdState {
    bool active = false;
    bool answered = false;
    FabReq req;
    uint64_t sent = 0;
    bool delivered = false;
    uint64_t first_answer = 0;  // cycle the first answer reached the L1
    uint64_t resent = 0;        // cycle the resend reached the home node
    int beats_seen = 0;
    int answers_seen = 0;       // whole answers that reached the L1
    bool mute = false;
    int last_op = -1;   // last answer: RSP op, or 16 + exclusive for RDAT
    LineData last_data;
    uint64_t line = 0;
  };
  void took_answer(IdState& s, int gen, uint64_t cycle);

  Dir& dir(uint64_t line) { return dir_[line]; }
  void schedule(uint64_t when, std::function<void()> fire);
  int latency();
  void process(uint64_t cycle);
  bool start(Request& r, uint64_t cycle);
  void writeback(Request& r, uint64_t cycle);
  void snoop_answer(const std::shared_ptr<Txn>& t, int agent, int op, bool snp_inv,
                    const LineData* data, uint64_t cycle);
  void finish(const std::shared_ptr<Txn>& t, uint64_t cycle);
  void answer(int agent, int id, int gen, uint64_t line, int rsp_op, bool with_data,
              bool exclusive, const LineData& data, uint64_t cycle, bool repeat = false);
  void token_request(int agent, int gen, uint64_t cycle);
  void token_release(int agent, int gen, uint64_t cycle);
  void l1_reset_cleanup(uint64_t cycle);
  void l1_request(const FabReq& q, uint64_t sent, uint64_t cycle);
  void check_l1_request(const FabReq& req, uint64_t cycle);
  void wb_beat(const FabWdat& w, uint64_t cycle);
  void check_l1_wdat(const FabWdat& w, uint64_t cycle);
  void check_l1_srsp(const FabSrsp& s, uint64_t cycle);
  void credit_step(DutInputs& in, uint64_t cycle);

  HomeConfig cfg_;
  Serial& serial_;
  Rng rng_;
  std::map<int, FabricClient*> clients_;
  std::map<uint64_t, Dir> dir_;
  std::map<uint64_t, LineData> mem_;
  std::list<Request> waiting_;
  std::multimap<uint64_t, std::function<void()>> events_;
  uint64_t now_ = 0;
  HomeStats stats_;

  // L1 outputs toward the DUT
  std::multimap<uint64_t, FabRsp> rsp_q_;
  std::multimap<uint64_t, FabRdat> rdat_q_;
  std::deque<L1Snoop> snp_q_;

  // L1 credit state
  bool l1_in_reset_ = true;
  bool cleanup_done_ = false;
  int l1_credits_[3] = {0, 0, 0};        // credits the L1 holds (REQ, WDAT, SRSP)
  int credits_to_return_[3] = {0, 0, 0};
  uint64_t stall_until_[3] = {0, 0, 0};
  int snp_credits_ = 0;                  // SNP credits the home node holds
  int snp_in_queue_ = 0;                 // snoops sent whose credit is not back
  uint64_t first_retry_ = 0;             // first SRSP RETRY of this token holding
  int last_gen_[64] = {0};               // generation each L1 id last used
  uint64_t retry_at_[64] = {0};          // cycle an RSP_RETRY reached each id
  uint64_t reset_fall_ = 0;              // cycle in which fab_reset_o fell
  int snp_credit_pulses_ = 0;
  uint64_t last_req_cycle_[64] = {0};
  uint64_t srsp_cycle_[64] = {0};
  int wdat_open_id_ = -1;                // a two-beat transfer with beat 0 sent
  bool wdat_open_snoop_ = false;
  bool retry_seen_ = false;
  bool ack_hang_reported_ = false;

  // L1 transaction state
  IdState ids_[64];
  std::map<int, Request> wb_pending_;    // writeback REQ waiting for its WDAT beats
  std::map<int, L1Snoop> l1_snoops_;     // by snoop id
  std::map<uint64_t, std::shared_ptr<Txn>> await_ack_;  // L1 grants waiting for COMP_ACK, by line
  std::map<std::pair<int, uint64_t>, std::shared_ptr<Txn>> agent_ack_;

  // Directed requesters with one writeback entry
  uint32_t single_wb_agents_ = 0;
  std::map<int, int> agent_wb_open_;
  std::map<int, std::vector<std::function<void()>>> agent_installs_;
  int next_snoop_id_ = 0;

  // Directed-test holds
  struct HeldAnswer {
    bool data = false;
    FabRsp rsp;
    FabRdat rdat[2];
  };
  std::map<int, std::vector<HeldAnswer>> held_answers_;
  std::map<int, std::deque<std::pair<FabReq, uint64_t>>> held_requests_;
  std::map<int, std::vector<FabWdat>> held_wdat_;

  // Token
  int token_holder_ = -1;
  bool token_fault_reported_ = false;
  std::deque<std::pair<int, int>> token_queue_;  // (agent, gen)
};

}  // namespace stv
