// =============================================================================
// traffic.h : random programs for the two core threads
// =============================================================================
#pragma once

#include <vector>

#include "env.h"

namespace stv {

constexpr uint64_t kTxRegion = 0x80000000ull;
constexpr uint64_t kPlainRegion = 0x90000000ull;
constexpr uint64_t kAgentRegion = 0xA0000000ull;
constexpr uint64_t kCrowdRegion = 0x80100000ull;
// Lines that only the injections use, in sets the crowd region leaves alone
constexpr uint64_t kInjectRegion = 0x90200800ull;
constexpr int kInjectLines = 16;

struct TrafficConfig {
  int tx_lines = 64;       // lines of the transactional region
  int hot_lines = 4;       // the first lines of that region
  int plain_lines = 16;    // lines of the plain-store region
  int crowd_lines = 24;    // lines that share two sets, to force evictions
  double crowd_p = 0.15;   // chance that an access picks one of them
  double conflict = 0.2;   // chance that an access picks a hot line
  double tx_p = 0.6;
  double constrained_p = 0.3;
  int tx_min = 1;
  int tx_max = 8;
  double store_p = 0.35;
  double nest_p = 0.05;
  double suspend_p = 0.05;
  double abort_p = 0.03;
  double stat_p = 0.05;
  double partial_p = 0.3;
  int plain_max = 8;        // accesses of a unit outside transactions
  int queue_ops = 8;        // ops kept queued per thread ahead of the core
};

// Generates ops for both threads and closes each doomed transaction
class Traffic {
 public:
  Traffic(Env& env, const TrafficConfig& cfg, uint64_t seed);
  void step(uint64_t cycle);   // call once per cycle
  void stop() { stopping_ = true; }
  void resume() { stopping_ = false; }
  bool drained() const;
  AgentConfig agent_config(double conflict) const;
  // Every line the programs can touch
  std::vector<uint64_t> lines() const;

  uint64_t units = 0;
  uint64_t txs = 0;

 private:
  void generate(int t);
  uint64_t pick(bool store, int t);
  uint64_t value(int t);
  uint64_t crowd_line(uint64_t i) const;

  Env& env_;
  TrafficConfig cfg_;
  Rng rng_;
  bool stopping_ = false;
  int closing_[2] = {0, 0};
  uint64_t counter_ = 0;
};

}  // namespace stv
