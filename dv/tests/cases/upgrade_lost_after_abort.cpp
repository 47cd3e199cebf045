// =============================================================================
// upgrade_lost_after_abort.cpp : UPGRADE outlives its dropped store and its line
// =============================================================================
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80104000ull;

}  // namespace

// Thread 0 reads X shared in a transaction and stores X, so UPGRADE is sent
// and the store parks. A snoop of another read line aborts the transaction,
// which drops the parked store, so nothing pins X's way any more. Thread 1's
// loads of the set then evict X, and only then is the UPGRADE answered
// RSP_GRANT_E without data. The grant must change no line: COMP_ACK is sent,
// X misses again, and a store to every line of the set still asks the home
// node for it.
STV_TEST(upgrade_lost_after_abort) {
  bring_up(env);
  env.home.config().grant_e_alone = false;
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };
  const uint64_t x = kBase;
  const uint64_t y = kBase + 0x40;
  const uint64_t line_x = line_of(x);

  // Shared read, store, abort
  env.do_tx(0, OP_TXBEGIN);
  env.do_load(0, y);
  env.do_load(0, x);
  env.home.answer_rule = [](int, int op, bool) { return op == REQ_UPGRADE ? int(ANSWER_HOLD) : int(ANSWER_SEND); };
  const uint64_t start = env.cycle();
  env.core.store(0, x + 8, 0xab0);
  env.run_until([&] { return log.count(REQ_UPGRADE, line_x, start) == 1; }, 2000, "the UPGRADE of X");
  const int upgrade_id = log.last(REQ_UPGRADE, line_x)->req.id;
  env.home.send_snoop_to_l1(SNP_INV, line_of(y), env.cycle());
  env.run_until([&] { return env.ref.thread(0).doomed; }, 2000, "the abort of thread 0");
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.cause == CAUSE_CONFLICT_EXT,
         "the transaction ended %d cause %s", end->tx_rsp.status, cause_name(end->tx_rsp.cause));

  // X leaves its set while the UPGRADE is out
  std::vector<OpP> evict;
  for (int k = 1; k <= 3 * kWays; ++k) evict.push_back(env.core.load(1, x + kSetStride * uint64_t(k)));
  for (auto& op : evict) env.wait(op);
  EXPECT(env, env.home.held_answers(upgrade_id) == 1, "the UPGRADE of X was answered before the evictions");

  // Grant without data
  const uint64_t granted = env.cycle();
  env.home.answer_rule = nullptr;
  env.home.release_answers(upgrade_id);
  env.run_until([&] { return log.count(REQ_COMP_ACK, line_x, granted) == 1; }, 2000, "the COMP_ACK of the UPGRADE");
  env.run(200);
  const uint64_t probe = env.cycle();
  env.do_load(1, x + 8);
  env.wait_idle();
  const int misses = log.count(REQ_RD_SHARED, line_x, probe);
  const int acks = log.count(REQ_COMP_ACK, line_x, granted) - log.count(REQ_COMP_ACK, line_x, probe);
  printf("upgrade_lost_after_abort: %d COMP_ACK, %d RD_UNIQUE after the grant, the load of X sent %d RD_SHARED\n",
         acks, log.count(REQ_RD_UNIQUE, line_x, granted), misses);
  EXPECT(env, acks == 1, "%d COMP_ACK for the UPGRADE of X", acks);
  EXPECT(env, log.count(REQ_RD_UNIQUE, line_x, granted) == 0, "the dropped store of X was sent again");
  EXPECT(env, misses == 1, "X was not evicted before its grant arrived, so the path was not reached");

  // Every line of the set is still shared
  for (int k = 0; k <= 3 * kWays && !Log::get().stopped(); ++k) {
    const uint64_t a = x + kSetStride * uint64_t(k);
    const uint64_t from = env.cycle();
    auto asked_for = [&] { return log.count(REQ_UPGRADE, line_of(a), from) + log.count(REQ_RD_UNIQUE, line_of(a), from); };
    env.do_store(1, a, 0x5200 + uint64_t(k));
    env.run_until([&] { return asked_for() > 0; }, 2000, "the request of a store to a line not held exclusive");
    env.wait_idle();
    const int asked = asked_for();
    EXPECT(env, asked == 1, "store to line 0x%llx sent %d UPGRADE or RD_UNIQUE", (unsigned long long)line_of(a), asked);
  }
  env.per_cycle = nullptr;
  for (int k = 0; k <= 3 * kWays; ++k) env.do_load(0, x + kSetStride * uint64_t(k));
}
