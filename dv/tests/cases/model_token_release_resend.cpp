// =============================================================================
// model_token_release_resend.cpp : resent TOKEN_REL reaches the home node late
// =============================================================================
#include "token_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x800e4000ull;
constexpr uint64_t kTimeout = 800;

}  // namespace

// Thread 0 commits an escalated transaction. The COMP of its TOKEN_REL is
// held past FAB_TIMEOUT, and the resend is kept in the fabric. Thread 1,
// whose abort count is already 4, asks to escalate meanwhile. The original
// COMP is delivered, and the resend reaches the home node a quarter of a
// timeout later, where it must not release the token a second time. Thread 1
// then gets the token, and a TOKEN_ACQ of agent B waits until thread 1 has
// released it. One id carries both token requests of the L1, so the resend
// always reaches the home node before thread 1's TOKEN_ACQ.
STV_TEST(model_token_release_resend) {
  token_bring_up(env, kTimeout);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };

  const uint64_t a = kBase;
  const uint64_t b = kBase + 0x1000;
  saturate_aborts(env, 1, b);
  escalate(env, 0, a);
  env.do_load(0, a);
  env.do_store(0, a + 8, 0x4d4);

  // Release with its COMP held and its resend kept in the fabric
  env.home.answer_rule = [](int id, int op, bool repeat) {
    return id == kFabIdToken && op == REQ_TOKEN_REL && !repeat ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };
  env.home.hold_request = [](const FabReq& q) { return q.id == kFabIdToken && q.resend; };
  const uint64_t start = env.cycle();
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "thread 0's escalated transaction answered %d", end->tx_rsp.status);
  OpP begin1 = env.core.txop(1, OP_TXBEGIN, true);
  env.run_until([&] { return log.count(REQ_TOKEN_REL, ~uint64_t(0), start, 1) == 1; }, 3 * kTimeout,
                "the resend of TOKEN_REL");
  EXPECT(env, log.count(REQ_TOKEN_ACQ, ~uint64_t(0), start) == 0,
         "thread 1 sent TOKEN_ACQ before thread 0's release was answered");
  const uint64_t grants = env.home.stats().tokens_granted;

  // Original COMP, then the resend reaches the home node
  const uint64_t released = env.cycle();
  env.home.release_answers(kFabIdToken);
  env.home.answer_rule = nullptr;
  env.run(kTimeout / 4);
  EXPECT(env, env.home.held_requests(kFabIdToken) >= 1, "the resend was not kept in the fabric");
  env.home.hold_request = nullptr;
  env.home.release_requests(kFabIdToken);

  env.wait(begin1, 4 * kTimeout);
  const SentReq* acq = log.last(REQ_TOKEN_ACQ);
  const std::vector<SeenAnswer> seen = log.answers_of(kFabIdToken, released);
  printf("model_token_release_resend: %zu answers on id %d after the release, TOKEN_ACQ in cycle %llu, "
         "%llu token grants\n",
         seen.size(), kFabIdToken, acq ? (unsigned long long)acq->cycle : 0ull,
         (unsigned long long)(env.home.stats().tokens_granted - grants));
  EXPECT(env, acq != nullptr, "thread 1 never sent TOKEN_ACQ");
  if (acq && !seen.empty()) {
    const uint64_t rest_end = seen.size() >= 2 ? seen[1].cycle + 1 : seen[0].cycle + kTimeout;
    EXPECT(env, acq->cycle >= rest_end, "TOKEN_ACQ in cycle %llu, before the id could be used again in cycle %llu",
           (unsigned long long)acq->cycle, (unsigned long long)rest_end);
  }
  EXPECT(env, begin1->tx_rsp.status == TX_OK && env.ref.thread(1).escalated,
         "thread 1's constrained TXBEGIN answered %d, escalated %d", begin1->tx_rsp.status,
         int(env.ref.thread(1).escalated));
  EXPECT(env, env.home.token_holder() == kL1, "the L1 does not hold the token for thread 1");

  // Agent B asks while thread 1 holds the token
  env.home.agent_request(kPhantomB, REQ_TOKEN_ACQ, 0, env.cycle());
  env.do_load(1, b);
  env.do_store(1, b + 8, 0x4d5);
  env.run(kTimeout);
  EXPECT(env, env.home.token_holder() == kL1, "agent B got the token while thread 1 runs escalated");
  OpP end1 = env.do_tx(1, OP_TXEND);
  EXPECT(env, end1->tx_rsp.status == TX_OK, "thread 1's escalated transaction answered %d", end1->tx_rsp.status);
  env.run_until([&] { return env.home.token_holder() == kPhantomB; }, 2000, "agent B to get the token");
  env.home.agent_request(kPhantomB, REQ_TOKEN_REL, 0, env.cycle());
  check_token_free(env, kTimeout);
  EXPECT(env, env.home.stats().token_resends >= 1, "no TOKEN_REL was resent");
}
