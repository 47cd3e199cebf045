// =============================================================================
// traffic.cpp : random programs for the two core threads
// =============================================================================
#include "traffic.h"

namespace stv {

Traffic::Traffic(Env& env, const TrafficConfig& cfg, uint64_t seed) : env_(env), cfg_(cfg), rng_(seed ^ 0x7a11) {}

// Line i of the crowd region: even lines in one set, odd lines in the next
uint64_t Traffic::crowd_line(uint64_t i) const {
  return (kCrowdRegion >> kOffsetBits) + (i / 2) * uint64_t(kSets) + (i % 2);
}

AgentConfig Traffic::agent_config(double conflict) const {
  AgentConfig a;
  for (int i = 0; i < cfg_.tx_lines; ++i) a.shared_lines.push_back((kTxRegion >> kOffsetBits) + uint64_t(i));
  for (int i = 0; i < cfg_.crowd_lines; ++i) a.shared_lines.push_back(crowd_line(uint64_t(i)));
  for (int i = 0; i < cfg_.hot_lines; ++i) a.hot_lines.push_back((kTxRegion >> kOffsetBits) + uint64_t(i));
  for (int i = 0; i < cfg_.plain_lines; ++i) a.read_lines.push_back((kPlainRegion >> kOffsetBits) + uint64_t(i));
  a.private_base = kAgentRegion;
  a.conflict = conflict;
  return a;
}

std::vector<uint64_t> Traffic::lines() const {
  std::vector<uint64_t> all;
  for (int i = 0; i < cfg_.tx_lines; ++i) all.push_back((kTxRegion >> kOffsetBits) + uint64_t(i));
  for (int i = 0; i < cfg_.plain_lines; ++i) all.push_back((kPlainRegion >> kOffsetBits) + uint64_t(i));
  for (int i = 0; i < cfg_.crowd_lines; ++i) all.push_back(crowd_line(uint64_t(i)));
  return all;
}

uint64_t Traffic::value(int t) {
  ++counter_;
  return (uint64_t(0xC0 + t) << 56) | (counter_ << 8) | rng_.below(256);
}

// Plain stores go to the plain region, to words that this thread owns, so
// that each word has one writer while its stores are still pending.
uint64_t Traffic::pick(bool store, int t) {
  if (store == false && rng_.chance(0.15)) {
    uint64_t line = rng_.below(uint64_t(cfg_.plain_lines));
    return kPlainRegion + line * kLineBytes + 8 * rng_.below(8);
  }
  (void)t;
  if (cfg_.crowd_lines > 0 && rng_.chance(cfg_.crowd_p))
    return (crowd_line(rng_.below(uint64_t(cfg_.crowd_lines))) << kOffsetBits) + 8 * rng_.below(8);
  uint64_t line = rng_.chance(cfg_.conflict) ? rng_.below(uint64_t(cfg_.hot_lines))
                                             : rng_.below(uint64_t(cfg_.tx_lines));
  return kTxRegion + line * kLineBytes + 8 * rng_.below(8);
}

void Traffic::generate(int t) {
  Core& core = env_.core;
  ++units;
  auto plain_store = [&](int thread) {
    uint64_t line = rng_.below(uint64_t(cfg_.plain_lines));
    uint64_t word = 2 * rng_.below(4) + uint64_t(thread);
    uint8_t mask = rng_.chance(cfg_.partial_p) ? uint8_t(1u << rng_.below(8)) : 0xff;
    core.store(thread, kPlainRegion + line * kLineBytes + 8 * word, value(thread), mask);
  };
  auto load = [&](int thread) {
    uint64_t a = pick(false, thread);
    int size = int(rng_.below(4));
    a &= ~uint64_t(size_bytes(size) - 1);
    a += uint64_t(size_bytes(size)) * rng_.below(uint64_t(8 / size_bytes(size)));
    core.load(thread, (a & ~uint64_t(7)) | (a & 7), size);
  };

  if (!rng_.chance(cfg_.tx_p)) {
    int n = rng_.range(1, cfg_.plain_max);
    for (int i = 0; i < n; ++i) {
      if (rng_.chance(0.3))
        plain_store(t);
      else
        load(t);
    }
    return;
  }

  ++txs;
  bool constrained = rng_.chance(cfg_.constrained_p);
  core.txop(t, OP_TXBEGIN, constrained);
  int depth = 1;
  int n = rng_.range(cfg_.tx_min, cfg_.tx_max);
  for (int i = 0; i < n; ++i) {
    if (rng_.chance(cfg_.nest_p)) {
      core.txop(t, OP_TXBEGIN);
      ++depth;
    }
    if (rng_.chance(cfg_.suspend_p)) {
      core.txop(t, OP_TXSUSPEND);
      if (rng_.chance(0.5)) plain_store(t);
      load(t);
      core.txop(t, OP_TXRESUME);
    }
    if (rng_.chance(cfg_.store_p)) {
      uint64_t a = pick(true, t);
      uint8_t mask = rng_.chance(cfg_.partial_p) ? uint8_t(rng_.next() | 1) : 0xff;
      core.store(t, a, value(t), mask);
    } else {
      load(t);
    }
    if (rng_.chance(cfg_.stat_p)) core.txop(t, OP_TXSTAT);
    if (depth > 1 && rng_.chance(0.3)) {
      core.txop(t, OP_TXEND);
      --depth;
    }
  }
  if (rng_.chance(cfg_.abort_p)) {
    core.txop(t, OP_TXABORT, false, uint8_t(rng_.next()));
    return;
  }
  for (; depth > 0; --depth) core.txop(t, OP_TXEND);
}

void Traffic::step(uint64_t cycle) {
  (void)cycle;
  if (env_.in_reset()) {
    closing_[0] = closing_[1] = 0;
    return;
  }
  for (int t = 0; t < 2; ++t) {
    const RefThread& th = env_.ref.thread(t);
    // After an abort note the rest of the transaction is dropped and the
    // transaction is closed, with TXABORT or with TXENDs.
    switch (closing_[t]) {
      case 0:
        if (th.doomed) {
          closing_[t] = 1;
          env_.core.flush_program(t);
        }
        break;
      case 1:
        if (env_.core.queued(t) || env_.core.tx_in_flight(t) || env_.core.loads_in_flight(t)) break;
        if (th.depth > 0 && th.doomed) {
          if (th.suspended) env_.core.txop(t, OP_TXRESUME);
          if (rng_.chance(0.5)) {
            env_.core.txop(t, OP_TXABORT, false, 0x11);
          } else {
            for (int d = 0; d < th.depth; ++d) env_.core.txop(t, OP_TXEND);
          }
          closing_[t] = 2;
        } else {
          closing_[t] = 0;
        }
        break;
      default:
        if (!th.doomed || th.depth == 0) closing_[t] = 0;
        break;
    }
    if (closing_[t]) continue;
    while (!stopping_ && env_.core.queued(t) < size_t(cfg_.queue_ops)) generate(t);
  }
}

bool Traffic::drained() const {
  return env_.core.idle() && !closing_[0] && !closing_[1] && env_.ref.thread(0).depth == 0 &&
         env_.ref.thread(1).depth == 0;
}

}  // namespace stv
