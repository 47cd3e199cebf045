// =============================================================================
// miss_burst_overflow_stores.cpp : stores behind a burst of cold load misses
// =============================================================================
#include <cstdio>
#include <map>
#include <vector>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase       = 0x80f40000ull;
constexpr int      kBanks[3]   = {2, 7, 12};
constexpr int      kWords      = 24;
constexpr int      kRounds     = 6;
constexpr uint64_t kBurst      = 300;
constexpr double   kStoreRate  = 0.4;
constexpr int      kOwedMax    = 8;
constexpr uint64_t kStatBound  = 5000;
constexpr uint64_t kDrainBound = 5000;

// Word k of round r: eight words on each bank, each in a line and set of its
// own, and a new way of those sets in every round, so each round starts cold
uint64_t word_of(int round, int k) {
  const int bank = kBanks[k / 8];
  const uint64_t set = uint64_t(2 * (k + 1) + (bank >> 3));
  return kBase + kWayStride * uint64_t(round) + kLineBytes * set + 8 * uint64_t(bank & 7);
}

// =============================================================================
// Core streams
// =============================================================================
// Both load ports carry a load in every cycle, taken in turn from the two
// threads, of a random word of the round. Each thread also owes a store to
// one of its words with a chance of 0.4 per cycle, and offers its oldest owed
// store whenever the store port is free. Thread t stores to the words k with
// k % 2 == t. The serial checker orders two pending plain stores of different
// threads to one word by acceptance, which a parked store does not keep.
class Burst {
 public:
  Burst(Env& env, PortWatch& watch) : env_(env) {
    env.core.stream = [this](int t, bool store) -> OpP {
      if (!running_) return nullptr;
      if (!store) return env_.core.load(t, word_of(round_, int(env_.rng.below(kWords))));
      if (!owed_[t]) return nullptr;
      OpP op = env_.core.store(t, word_of(round_, store_word(t)), value(t));
      offered_.push_back(op);
      return op;
    };
    watch.each_cycle = [this](uint64_t cycle) { sample(cycle); };
  }
  ~Burst() { env_.core.stream = nullptr; }

  void start(int round) {
    round_ = round;
    running_ = true;
  }

  // The owed stores go into the program, where they wait for the store port
  void stop() {
    running_ = false;
    for (int t = 0; t < 2; ++t) {
      for (; owed_[t] > 0; --owed_[t])
        tail_.push_back(env_.core.store(t, word_of(round_, store_word(t)), value(t)));
    }
  }

  bool tail_accepted() const {
    for (const OpP& op : tail_)
      if (!op->accepted) return false;
    return true;
  }
  int tail_waiting() const {
    int n = 0;
    for (const OpP& op : tail_) n += !op->accepted;
    return n;
  }

  uint64_t stores[2] = {0, 0};
  uint64_t longest_refusal[2] = {0, 0};
  uint64_t paired_wakes = 0;
  uint64_t first_paired_wake = 0;

 private:
  int store_word(int t) { return 2 * int(env_.rng.below(kWords / 2)) + t; }
  uint64_t value(int t) { return (uint64_t(0xA0 + t) << 56) | (uint64_t(round_) << 40) | ++serial_; }

  void sample(uint64_t cycle) {
    const DutOutputs& out = env_.out_;

    // Owed stores
    for (const OpP& op : offered_)
      if (op->accepted && op->accept_cycle == cycle) {
        --owed_[op->thread];
        ++stores[op->thread];
        last_store_[op->thread] = cycle;
      }
    offered_.clear();
    for (int t = 0; t < 2; ++t) {
      if (running_ && owed_[t] < kOwedMax && env_.rng.chance(kStoreRate)) ++owed_[t];
      if (owed_[t] && last_store_[t] && cycle - last_store_[t] > longest_refusal[t])
        longest_refusal[t] = cycle - last_store_[t];
    }

    // Two missed loads of one thread and line answered in one cycle
    for (int p = 0; p < 2; ++p) {
      if (!out.ld_rsp_valid[p]) continue;
      const LoadRsp& rsp = out.ld_rsp[p];
      accepted_.erase(key(rsp.thread, rsp.id));
    }
    if (out.ld_rsp_valid[0] && out.ld_rsp_valid[1] && out.ld_rsp[0].thread == out.ld_rsp[1].thread &&
        out.ld_rsp[0].status != LD_REPLAY && out.ld_rsp[1].status != LD_REPLAY) {
      const auto a = missed_.find(key(out.ld_rsp[0].thread, out.ld_rsp[0].id));
      const auto b = missed_.find(key(out.ld_rsp[1].thread, out.ld_rsp[1].id));
      if (a != missed_.end() && b != missed_.end() && a->second == b->second) {
        if (!paired_wakes++) first_paired_wake = cycle;
        STV_INFO(cycle, "burst: thread %d loads of line 0x%llx woken together on both ports",
                 out.ld_rsp[0].thread, (unsigned long long)(a->second << kOffsetBits));
      }
    }
    for (int p = 0; p < 2; ++p)
      if (out.ld_rsp_valid[p]) missed_.erase(key(out.ld_rsp[p].thread, out.ld_rsp[p].id));

    // A load not answered three cycles after its acceptance has missed
    for (int p = 0; p < 2; ++p)
      if (out.ld_ready[p] && env_.in_.ld_valid[p])
        accepted_[key(env_.in_.ld[p].thread, env_.in_.ld[p].id)] = {cycle, line_of(env_.in_.ld[p].addr)};
    for (const auto& [id, load] : accepted_)
      if (cycle == load.first + 3) missed_[id] = load.second;
  }

  static int key(int thread, int id) { return (thread << 8) | id; }

  Env& env_;
  bool running_ = false;
  int round_ = 0;
  int owed_[2] = {0, 0};
  uint64_t serial_ = 0;
  uint64_t last_store_[2] = {0, 0};
  std::vector<OpP> offered_;
  std::vector<OpP> tail_;
  std::map<int, std::pair<uint64_t, uint64_t>> accepted_;
  std::map<int, uint64_t> missed_;
};

}  // namespace

// =============================================================================
// Load-miss burst with stores to the same words
// =============================================================================
// Each round takes 24 words on banks 2, 7 and 12, one per cold line, so the
// burst needs more lines than there are MSHRs. For 300 cycles both load ports
// carry a load of a random word in every cycle, alternating between the
// threads, while each thread stores to its half of the words about 0.4 times
// a cycle. No snoop, error or transaction is involved. A missed load that finds
// every MSHR busy is delayed or replayed, and a store parked on a miss is
// performed when its line is installed (sections 4.3 to 4.5 of the interface
// specification).
//
// The loads then stop. The stores still owed by each thread are put in its
// program, each must be accepted and performed, and a TXSTAT of each thread
// must be answered within 5,000 cycles. Every word is then read back against
// the serial image. The run counts the cycles in which both ports answered
// missed loads of one thread and line together.
STV_TEST(miss_burst_overflow_stores) {
  bring_up(env);
  env.core.replay_limit = 100000;
  PortWatch watch(env);
  Burst burst(env, watch);
  uint64_t stores0[2] = {0, 0};

  for (int round = 0; round < kRounds && !Log::get().stopped(); ++round) {
    const uint64_t start = env.cycle();
    burst.start(round);
    env.run(kBurst);
    burst.stop();

    OpP stat[2] = {env.core.txop(0, OP_TXSTAT), env.core.txop(1, OP_TXSTAT)};
    const uint64_t stopped = env.cycle();
    env.run_until([&] { return stat[0]->done && stat[1]->done; }, kStatBound, "a TXSTAT of each thread");
    printf("miss_burst_overflow_stores: round %d from cycle %llu: %llu and %llu stores accepted in the burst, "
           "longest store refusal %llu and %llu cycles, TXSTATs %s %llu cycles after the loads stopped, %llu "
           "paired wakes so far\n",
           round, (unsigned long long)start, (unsigned long long)(burst.stores[0] - stores0[0]),
           (unsigned long long)(burst.stores[1] - stores0[1]), (unsigned long long)burst.longest_refusal[0],
           (unsigned long long)burst.longest_refusal[1], stat[0]->done && stat[1]->done ? "answered" : "waiting",
           (unsigned long long)(env.cycle() - stopped), (unsigned long long)burst.paired_wakes);
    EXPECT(env, Log::get().failed() || burst.tail_accepted(),
           "round %d: %d stores owed when the loads stopped were never accepted", round, burst.tail_waiting());
    stores0[0] = burst.stores[0];
    stores0[1] = burst.stores[1];
    if (Log::get().failed()) break;
    env.wait_idle(kDrainBound);

    // Read back
    for (int k = 0; k < kWords && !Log::get().stopped(); ++k) {
      const uint64_t word = word_of(round, k);
      OpP load = env.do_load(k & 1, word);
      const uint64_t want = env.serial.committed(word);
      EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
             "round %d: word 0x%llx reads back %s 0x%llx, 0x%llx expected", round, (unsigned long long)word,
             status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
    }
  }

  printf("miss_burst_overflow_stores: %llu cycles with missed loads of one thread and line answered on both ports, "
         "the first in cycle %llu\n",
         (unsigned long long)burst.paired_wakes, (unsigned long long)burst.first_paired_wake);
  if (Log::get().failed()) return;
  EXPECT(env, burst.paired_wakes > 0,
         "no cycle answered two missed loads of one thread and line on both ports, so the burst never reached the "
         "wake it is meant to load");
  env.wait_idle();
}
