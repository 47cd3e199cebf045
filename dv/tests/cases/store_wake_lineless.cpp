// =============================================================================
// store_wake_lineless.cpp : Lost UPGRADE next to an unrelated install
// =============================================================================
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80240000ull;
constexpr uint64_t kOtherBase = 0x80a41000ull;
constexpr int kFirstOffset = -12;
constexpr int kLastOffset = 8;

// Store pipe entry to the REQ of its miss, and the REQ output flop
constexpr uint64_t kMissToReq = 4;
constexpr uint64_t kRequestFlop = 1;
// Cycles from the end of the lost UPGRADE's entry to the store's next pass
constexpr uint64_t kWakeToPass = 1;

struct Round {
  int offset;
  uint64_t gap;
  uint64_t allowed;
  bool measured;
};

// First request of an opcode for a line from a cycle on
const SentReq* first_from(const FabricLog& log, int op, uint64_t line, uint64_t from) {
  for (const auto& r : log.reqs)
    if (r.req.op == op && r.req.line == line && r.cycle >= from) return &r;
  return nullptr;
}

// Requests other than the two of interest presented between two cycles
int others_between(const FabricLog& log, uint64_t from, uint64_t to) {
  int n = 0;
  for (const auto& r : log.reqs) n += r.cycle > from && r.cycle < to;
  return n;
}

Round run_round(Env& env, FabricLog& log, int round, int offset) {
  Round out{offset, 0, 0, false};
  const uint64_t x = kBase + 0x40 * uint64_t(round);
  const uint64_t z = kOtherBase + 0x40 * uint64_t(round);
  const uint64_t line_x = line_of(x);
  const uint64_t value = 0x5a5a000000000000ull | (uint64_t(round) << 8) | 0x11;

  // X shared in the L1 outside any transaction
  env.do_load(1, x);
  env.wait_idle();

  // Tracked store to X, whose UPGRADE is held
  env.home.answer_rule = [](int, int op, bool) { return op == REQ_UPGRADE ? int(ANSWER_HOLD) : int(ANSWER_SEND); };
  env.do_tx(0, OP_TXBEGIN);
  const uint64_t start = env.cycle();
  OpP st = env.core.store(0, x + 8, value);
  env.run_until([&] { return log.count(REQ_UPGRADE, line_x, start) == 1; }, 2000, "the UPGRADE of X");
  const int upgrade_id = log.last(REQ_UPGRADE, line_x)->req.id;

  // Loads of the set evict X while the UPGRADE is out
  std::vector<OpP> evict;
  for (int k = 1; k <= 3 * kWays; ++k) evict.push_back(env.core.load(1, x + kSetStride * uint64_t(k)));
  for (auto& op : evict) env.wait(op);
  env.run(50);

  // A load miss of Z in another set, whose fill is held
  env.home.answer_rule = [](int, int op, bool) {
    return op == REQ_UPGRADE || op == REQ_RD_SHARED ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };
  const uint64_t z_start = env.cycle();
  OpP fill = env.core.load(1, z);
  env.run_until([&] { return log.count(REQ_RD_SHARED, line_of(z), z_start) == 1; }, 2000, "the RD_SHARED of Z");
  const int fill_id = log.last(REQ_RD_SHARED, line_of(z))->req.id;
  env.run(20);
  env.home.answer_rule = nullptr;

  // Grant without data and the fill, the given number of cycles apart
  const uint64_t granted = env.cycle();
  const int lead = offset < 0 ? -offset : 0;
  if (lead == 0) env.home.release_answers(upgrade_id);
  for (int c = 0; c < lead; ++c) {
    if (c == 0) env.home.release_answers(fill_id);
    env.run(1);
  }
  if (lead > 0) env.home.release_answers(upgrade_id);
  for (int c = 0; c < offset; ++c) env.run(1);
  if (offset >= 0) env.home.release_answers(fill_id);

  env.run_until([&] { return log.count(REQ_COMP_ACK, line_x, granted) == 1; }, 2000, "the COMP_ACK of the UPGRADE");
  env.run_until([&] { return log.count(REQ_RD_UNIQUE, line_x, granted) > 0; }, 2000, "the RD_UNIQUE of the store");
  env.wait(st, 4000);
  env.wait(fill, 4000);
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "round %d: the transaction of the store ended with status %d", round,
         end->tx_rsp.status);

  const SentReq* ack = first_from(log, REQ_COMP_ACK, line_x, granted);
  const SentReq* unique = first_from(log, REQ_RD_UNIQUE, line_x, granted);
  if (ack != nullptr && unique != nullptr && unique->cycle > ack->cycle) {
    // The COMP_ACK leaves through the REQ flop one cycle after it is first
    // offered at the earliest, so the store's REQ may follow it by this many
    // cycles, plus one for every other request sent in between
    out.gap = unique->cycle - ack->cycle;
    out.allowed = kWakeToPass + kMissToReq - kRequestFlop + uint64_t(others_between(log, ack->cycle, unique->cycle));
    out.measured = true;
  }
  EXPECT(env, out.measured, "round %d: no RD_UNIQUE of X after the COMP_ACK of its UPGRADE", round);
  EXPECT(env, !out.measured || out.gap <= out.allowed,
         "round %d, fill %d cycles after the grant: the store's RD_UNIQUE came %llu cycles after the COMP_ACK, at "
         "most %llu allowed",
         round, offset, (unsigned long long)out.gap, (unsigned long long)out.allowed);
  EXPECT(env, log.count(REQ_RD_UNIQUE, line_x, granted) == 1, "round %d: the store of X sent %d RD_UNIQUE", round,
         log.count(REQ_RD_UNIQUE, line_x, granted));

  // The committed store reaches memory
  env.home.send_snoop_to_l1(SNP_INV, line_x, env.cycle());
  env.wait_idle(10000);
  const uint64_t want = env.serial.committed(x + 8);
  const uint64_t held = env.home.memory(line_x).word[1];
  EXPECT(env, held == want, "round %d: memory holds 0x%llx for the store of X, 0x%llx committed", round,
         (unsigned long long)held, (unsigned long long)want);
  return out;
}

}  // namespace

// Thread 0 stores to X inside a transaction while X is held shared, so an
// UPGRADE is sent and held, and the store parks. Thread 1 evicts X, so the
// UPGRADE is lost, and misses on an unrelated line Z. The grant without data
// and the fill of Z are then released at offsets that sweep the install of Z
// across the end of the UPGRADE. In every round the store must miss again
// with RD_UNIQUE within the wake latency, and its data must reach memory.
STV_TEST(store_wake_lineless) {
  bring_up(env);
  env.home.config().grant_e_alone = false;
  env.home.config().latency_min = 10;
  env.home.config().latency_max = 10;
  FabricLog log(env);
  std::vector<Round> rounds;
  int round = 0;
  for (int offset = kFirstOffset; offset <= kLastOffset && !Log::get().stopped(); ++offset) {
    rounds.push_back(run_round(env, log, round, offset));
    ++round;
  }
  clear_rules(env);
  printf("store_wake_lineless: fill offset and cycles from COMP_ACK to RD_UNIQUE (allowed)\n");
  for (const auto& r : rounds)
    printf("  %3d  %3llu (%llu)%s\n", r.offset, (unsigned long long)r.gap, (unsigned long long)r.allowed,
           r.measured ? "" : "  not measured");
}
