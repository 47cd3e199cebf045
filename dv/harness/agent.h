// =============================================================================
// agent.h : transaction-level cache with the same TM rules as the L1
// =============================================================================
#pragma once

#include <map>
#include <set>
#include <vector>

#include "home.h"

namespace stv {

struct AgentConfig {
  std::vector<uint64_t> shared_lines;  // transactional region
  std::vector<uint64_t> hot_lines;     // picked with probability `conflict`
  std::vector<uint64_t> read_lines;    // read-only for agents (L1 plain stores)
  uint64_t private_base = 0;
  double conflict = 0.2;
  int tx_min = 1;
  int tx_max = 6;
  double write_p = 0.4;
  double constrained_p = 0.5;
  double plain_p = 0.2;
  double evict_p = 0.01;
  int think_min = 20;
  int think_max = 200;
  int backoff_min = 20;
  int backoff_max = 300;
};

struct AgentStats {
  uint64_t commits = 0;
  uint64_t aborts = 0;
  uint64_t plain_ops = 0;
  uint64_t escalated_commits = 0;
  uint64_t escalated_aborts = 0;
  int max_attempts_escalated = 0;
  uint64_t retries_sent = 0;
};

class Agent : public FabricClient {
 public:
  Agent(int index, HomeNode& home, Serial& serial, const AgentConfig& cfg, uint64_t seed);

  void step(uint64_t cycle);
  void stop() { stopping_ = true; }
  void resume() { stopping_ = false; }
  bool quiet() const { return state_ == IDLE && !outstanding_; }
  const AgentStats& stats() const { return stats_; }
  std::string describe() const;
  int index() const { return index_; }

  int snoop(uint64_t line, int op, uint64_t cycle, LineData& data) override;
  void granted(uint64_t line, bool exclusive, const LineData& data, uint64_t cycle) override;
  void retried(uint64_t line, uint64_t cycle) override;
  void token_granted(uint64_t cycle) override;

 private:
  enum State { IDLE, TOKEN_WAIT, RUN, WAIT_LINE, BACKOFF };
  struct CacheLine {
    bool excl = false;
    bool dirty = false;
    LineData data;
  };
  struct Access {
    bool write = false;
    uint64_t waddr = 0;
    uint8_t mask = 0xff;
    uint64_t value = 0;
  };

  void new_work(uint64_t cycle);
  void begin_attempt(uint64_t cycle);
  void abort(uint64_t cycle);
  void commit(uint64_t cycle);
  void release_token(uint64_t cycle);
  uint64_t pick_line(bool write);
  uint64_t unique_value();

  int index_;
  int writer_;
  HomeNode& home_;
  Serial& serial_;
  AgentConfig cfg_;
  Rng rng_;
  std::map<uint64_t, CacheLine> cache_;

  State state_ = IDLE;
  bool stopping_ = false;
  bool outstanding_ = false;
  uint64_t next_time_ = 0;
  std::vector<Access> work_;
  bool tx_ = false;
  bool constrained_ = false;
  size_t pc_ = 0;
  int attempts_ = 0;
  std::set<uint64_t> rset_;
  std::set<uint64_t> wset_;
  std::map<uint64_t, LineData> backup_;
  std::set<uint64_t> written_words_;
  std::vector<WordRef> reads_;
  std::vector<WordRef> writes_;
  int consec_aborts_ = 0;
  bool holding_token_ = false;
  bool token_fault_reported_ = false;
  bool window_open_ = false;
  uint64_t window_start_ = 0;
  uint64_t counter_ = 0;
  AgentStats stats_;
};

}  // namespace stv
