// =============================================================================
// upgrade_lost.cpp : UPGRADE answered after its shared line left the L1
// =============================================================================
#include <algorithm>
#include <vector>
#include "env.h"
#include "regs.h"

using namespace stv;

namespace {

constexpr uint64_t kBase = 0x800c0000ull;
constexpr uint64_t kStride = uint64_t(kSets) * kLineBytes;

// Requests of the L1 as the home node receives them
struct Sent {
  uint64_t cycle;
  int op;
  uint64_t line;
};

class Requests {
 public:
  explicit Requests(Env& env) : env_(env) {
    env.home.on_l1_request = [this](uint64_t c, const FabReq& q) { list_.push_back({c, q.op, q.line}); };
  }
  ~Requests() { env_.home.on_l1_request = nullptr; }
  int count(int op, uint64_t line, uint64_t from = 0) const {
    int n = 0;
    for (const auto& s : list_) n += s.op == op && s.line == line && s.cycle >= from;
    return n;
  }
  // A store to a line held shared must ask the home node for it
  int for_store(uint64_t line, uint64_t from) const {
    return count(REQ_UPGRADE, line, from) + count(REQ_RD_UNIQUE, line, from);
  }

 private:
  Env& env_;
  std::vector<Sent> list_;
};

uint32_t read(Env& env, uint32_t addr) {
  uint32_t v = 0;
  env.apb_read(addr, &v);
  return v;
}

void bring_up(Env& env) {
  env.reset(8);
  env.run(40);
  // Every read is answered shared, so stores to the lines send UPGRADE
  env.home.config().grant_e_alone = false;
}

// Holds the home node's answers to requests received from now on
void hold_answers(Env& env) {
  env.home.config().latency_min = 2000;
  env.home.config().latency_max = 2000;
}

void release_answers(Env& env) {
  env.home.config().latency_min = HomeConfig().latency_min;
  env.home.config().latency_max = HomeConfig().latency_max;
}

// Stores to every line of the set must each ask the home node, then the set
// is refilled and the lines read back against the reference model. The
// newest lines go first, because each store that misses evicts another line.
void check_set(Env& env, const Requests& req, uint64_t base, int first, int last) {
  for (int k = last - 1; k >= first && !Log::get().stopped(); --k) {
    const uint64_t a = base + kStride * uint64_t(k);
    const uint64_t from = env.cycle();
    env.do_store(0, a + 16, 0x5100 + uint64_t(k));
    env.run_until([&] { return req.for_store(line_of(a), from) > 0; }, 2000, "the request of a store to a shared line");
    env.wait_idle();
    EXPECT(env, req.for_store(line_of(a), from) == 1, "store to line 0x%llx sent %d UPGRADE or RD_UNIQUE",
           (unsigned long long)line_of(a), req.for_store(line_of(a), from));
  }
  for (int k = 0; k < 2 * kWays; ++k) env.do_load(1, base + kStride * uint64_t(last + 4 + k));
  env.wait_idle();
  for (int k = first; k < last; ++k) {
    env.do_load(1, base + kStride * uint64_t(k));
    env.do_load(1, base + kStride * uint64_t(k) + 16);
  }
}

}  // namespace

// A store joins the RD_SHARED of a load, so its UPGRADE follows the install
// of the shared line, and loads to the set then try to evict the line. A
// parked store holds the way of its line in the store data buffer, so the
// line can stay. Either way the GRANT_E without data must leave the lines of
// the set as they are: when the line left, the store misses again with
// RD_UNIQUE, and a store to every line now in the set still asks.
STV_TEST(upgrade_lost_evicted) {
  bring_up(env);
  Requests req(env);
  const uint64_t a = kBase;
  const uint64_t start = env.cycle();
  OpP first = env.core.load(1, a + 8);
  env.run_until([&] { return req.count(REQ_RD_SHARED, line_of(a), start) == 1; }, 400, "the RD_SHARED");
  hold_answers(env);
  OpP st = env.core.store(0, a, 0xe1e1);
  env.run_until([&] { return req.count(REQ_UPGRADE, line_of(a), start) == 1; }, 4000, "the UPGRADE");
  release_answers(env);
  env.wait(first);

  std::vector<OpP> loads;
  for (int k = 1; k <= 2 * kWays; ++k) loads.push_back(env.core.load(1, a + kStride * uint64_t(k)));
  for (auto& l : loads) env.wait(l);
  env.wait(st, 40000);
  env.run_until([&] { return req.count(REQ_COMP_ACK, line_of(a), start) >= 2; }, 2000, "the COMP_ACK of the UPGRADE");
  env.run(200);
  env.wait_idle();
  printf("upgrade_lost_evicted: %d RD_UNIQUE after the UPGRADE\n", req.count(REQ_RD_UNIQUE, line_of(a), start));
  EXPECT(env, req.count(REQ_RD_UNIQUE, line_of(a), start) <= 1, "the store after the UPGRADE sent %d RD_UNIQUE",
         req.count(REQ_RD_UNIQUE, line_of(a), start));
  env.do_load(1, a);
  check_set(env, req, a, 1, 2 * kWays + 1);
}

// The shared line of an outstanding UPGRADE holds a double-bit error, and a
// load invalidates it. A line of the same set then refills the way. The
// GRANT_E without data must not make that line exclusive.
STV_TEST(upgrade_lost_invalidated) {
  bring_up(env);
  Requests req(env);
  const uint64_t a = kBase + 0x40;

  // The set is full of shared lines, so a refill takes the invalidated way
  for (int k = 1; k < kWays; ++k) env.do_load(1, a + kStride * uint64_t(k));
  env.wait_idle();

  // The fill of the line takes the flip in word 0, and the load reads word 1
  env.ref.provoked.ecc = true;
  const uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));
  env.apb_write(reg::kIrqStatus, reg::kIrqInjDone);
  env.apb_write(reg::kInjPos, reg::inj_pos(3, 40));
  env.apb_write(reg::kInjCtrl, reg::kInjArm | reg::inj_target(reg::kInjData) | reg::inj_flip(3));
  env.do_load(1, a + 8);
  EXPECT(env, (read(env, reg::kIrqStatus) & reg::kIrqInjDone) != 0, "the armed injection never flipped its bits");
  env.wait_idle();

  hold_answers(env);
  const uint64_t start = env.cycle();
  OpP st = env.core.store(0, a + 8, 0xe2e2);
  env.run_until([&] { return req.count(REQ_UPGRADE, line_of(a), start) == 1; }, 2000, "the UPGRADE");
  release_answers(env);

  OpP bad = env.core.load(1, a);
  env.run_until([&] { return read(env, reg::cnt_err(reg::kDataUe)) == ue0 + 1; }, 400, "the DATA_UE of word 0");
  OpP refill = env.core.load(1, a + kStride * uint64_t(kWays));
  env.wait(refill);
  env.wait(bad, 40000);
  env.wait(st, 40000);
  env.wait_idle(40000);
  EXPECT(env, bad->replays >= 1, "the load of the word with the error was not replayed");
  env.run_until([&] { return req.count(REQ_RD_UNIQUE, line_of(a), start) > 0; }, 2000, "the RD_UNIQUE of the store");
  env.wait_idle();
  EXPECT(env, req.count(REQ_RD_UNIQUE, line_of(a), start) == 1, "the store after the lost UPGRADE sent %d RD_UNIQUE",
         req.count(REQ_RD_UNIQUE, line_of(a), start));
  env.do_load(1, a + 8);
  check_set(env, req, a, 1, kWays + 1);
}

// =============================================================================
// Lost UPGRADE with its way refilled
// =============================================================================
// A store to X joins the load miss that brings X in shared, so it parks on an
// UPGRADE, whose grant is held. Thread 1 then loads 9 to 16 new lines of X's
// set at once, which evicts X in some rounds and refills its way. The grant
// must change no line. The store of X misses again with RD_UNIQUE, which is
// held while thread 1 stores to each new line, newest first, and each of
// those stores must send exactly one UPGRADE or RD_UNIQUE. A snoop of each
// line then finds the stored value in memory.
STV_TEST(upgrade_lost_refilled) {
  bring_up(env);
  Requests req(env);
  bool hold_upgrade = false, hold_unique = false;
  int upgrade_id = -1, unique_id = -1;
  env.home.answer_rule = [&](int id, int op, bool repeat) {
    if (repeat) return int(ANSWER_SEND);
    if (hold_upgrade && op == REQ_UPGRADE) {
      upgrade_id = id;
      hold_upgrade = false;
      return int(ANSWER_HOLD);
    }
    if (hold_unique && op == REQ_RD_UNIQUE) {
      unique_id = id;
      hold_unique = false;
      return int(ANSWER_HOLD);
    }
    return int(ANSWER_SEND);
  };

  int evicted = 0;
  for (int round = 0; round < kWays && !Log::get().stopped(); ++round) {
    const int refills = kWays + 1 + round;
    const uint64_t base = kBase + 0x400 + kLineBytes * uint64_t(round);
    auto line_k = [&](int k) { return base + kStride * uint64_t(k); };
    const uint64_t x = line_k(0);

    // Store to X parked on its UPGRADE
    const uint64_t start = env.cycle();
    hold_upgrade = true;
    upgrade_id = -1;
    OpP first = env.core.load(1, x + 8);
    env.run_until([&] { return req.count(REQ_RD_SHARED, line_of(x), start) == 1; }, 400, "the RD_SHARED of X");
    OpP st = env.core.store(0, x, 0xe3e30000ull | uint64_t(round));
    env.wait(first);
    env.run_until([&] { return upgrade_id >= 0; }, 2000, "the UPGRADE of X");
    if (upgrade_id < 0) break;

    // Ways refilled
    std::vector<OpP> loads;
    for (int k = 1; k <= refills; ++k) loads.push_back(env.core.load(1, line_k(k) + 8));
    for (auto& l : loads) env.wait(l);
    std::vector<int> newest;
    for (int k = 1; k <= refills; ++k) newest.push_back(k);
    std::sort(newest.begin(), newest.end(),
              [&](int a, int b) { return loads[size_t(a - 1)]->done_cycle > loads[size_t(b - 1)]->done_cycle; });

    // Grant of the UPGRADE, with a new miss of X held
    hold_unique = true;
    unique_id = -1;
    env.home.release_answers(upgrade_id);
    env.run_until([&] { return req.count(REQ_COMP_ACK, line_of(x), start) >= 2; }, 2000, "the COMP_ACK of the UPGRADE");
    env.run(100);
    hold_unique = false;
    const bool lost = unique_id >= 0;
    evicted += lost;

    // Each new line still shared
    for (int k : newest) {
      if (Log::get().stopped()) break;
      const uint64_t a = line_k(k);
      const uint64_t from = env.cycle();
      env.do_store(1, a + 16, 0x5300 + uint64_t(32 * round + k));
      for (int c = 0; c < 2000 && req.for_store(line_of(a), from) == 0; ++c) env.tick();
      env.run(20);
      EXPECT(env, req.for_store(line_of(a), from) == 1, "round %d (X %s): store to line %d (0x%llx) sent %d UPGRADE or "
             "RD_UNIQUE", round, lost ? "evicted" : "kept", k, (unsigned long long)line_of(a),
             req.for_store(line_of(a), from));
    }

    // Store of X completed, every line in memory
    if (lost) env.home.release_answers(unique_id);
    env.wait(st, 4000);
    env.wait_idle();
    EXPECT(env, req.count(REQ_RD_UNIQUE, line_of(x), start) == int(lost), "round %d: %d RD_UNIQUE for X", round,
           req.count(REQ_RD_UNIQUE, line_of(x), start));
    for (int k = 0; k <= refills; ++k) {
      const uint64_t a = line_k(k);
      env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
      env.wait_idle();
      for (int w = 0; w < 3; w += 2) {
        const uint64_t want = env.serial.committed(a + 8 * uint64_t(w));
        const uint64_t held = env.home.memory(line_of(a)).word[w];
        EXPECT(env, held == want, "round %d: memory holds 0x%llx for word %d of line %d, 0x%llx expected", round,
               (unsigned long long)held, w, k, (unsigned long long)want);
      }
    }
  }
  env.home.answer_rule = nullptr;
  printf("upgrade_lost_refilled: X evicted under its UPGRADE in %d of %d rounds\n", evicted, kWays);
  EXPECT(env, evicted > 0, "X was never evicted while its UPGRADE was outstanding");
}
