// =============================================================================
// token_answer_lost.cpp : late TOKEN_ACQ answer and lost TOKEN_REL answer
// =============================================================================
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x800e8000ull;
constexpr uint64_t kTimeout = 500;

}  // namespace

// The grant of thread 0's TOKEN_ACQ is held for two timeouts, which must not
// resend it. The escalated transaction is then snooped until its RETRY window
// closes and it aborts. The COMP of its TOKEN_REL is lost, agent B takes the
// token meanwhile, and thread 0 asks to escalate again. The resend must be
// answered with the kept COMP without a second release, thread 0 must wait
// for that answer and then for B, and the token stays with one holder.
STV_TEST(token_answer_lost) {
  bring_up(env);
  set_timeout(env, kTimeout);
  watch_token(env);
  FabricLog log(env);
  // RETRY answers by the cycle their snoop was accepted
  uint64_t snoop_sent[64] = {0};
  uint64_t first_retry = 0;
  uint64_t last_retry = 0;
  uint64_t retries = 0;
  env.per_cycle = [&](uint64_t c) {
    log.sample(c);
    if (env.in_.snp_valid) snoop_sent[env.in_.snp.id & 63] = c;
    if (env.out_.srsp_valid && env.out_.srsp.op == SRSP_RETRY) {
      const uint64_t sent = snoop_sent[env.out_.srsp.id & 63];
      if (!first_retry) first_retry = sent;
      last_retry = sent;
      ++retries;
    }
  };

  const uint64_t a = kBase;
  saturate_aborts(env, 0, a);

  // Late grant
  env.home.answer_rule = [](int id, int op, bool) {
    return id == kFabIdToken && op == REQ_TOKEN_ACQ ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };
  const uint64_t start = env.cycle();
  OpP begin = env.core.txop(0, OP_TXBEGIN, true);
  env.run_until([&] { return env.home.held_answers(kFabIdToken) == 1; }, 1000, "the token grant");
  env.run(2 * kTimeout);
  EXPECT(env, !begin->done, "the escalating TXBEGIN was answered before its token grant arrived");
  EXPECT(env, log.count(REQ_TOKEN_ACQ, ~uint64_t(0), start) == 1, "TOKEN_ACQ sent %d times while its grant was held",
         log.count(REQ_TOKEN_ACQ, ~uint64_t(0), start));
  env.home.answer_rule = nullptr;
  env.home.release_answers(kFabIdToken);
  env.wait(begin);
  EXPECT(env, begin->tx_rsp.status == TX_OK && env.ref.thread(0).escalated, "the late grant did not escalate thread 0");

  // Snoops until the window closes
  env.do_load(0, a);
  env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
  env.home.answer_rule = [](int id, int op, bool repeat) {
    return id == kFabIdToken && op == REQ_TOKEN_REL && !repeat ? int(ANSWER_LOSE) : int(ANSWER_SEND);
  };
  env.run_until([&] { return env.ref.thread(0).doomed; }, uint64_t(kRetryWindow) + 4000, "the RETRY window to close");
  const uint64_t abort_cycle = env.cycle();

  // Lost release, B takes the token, thread 0 asks again
  env.run_until([&] { return env.home.token_holder() != kL1; }, 400, "the release to reach the home node");
  env.home.agent_request(kPhantomB, REQ_TOKEN_ACQ, 0, env.cycle());
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.cause == CAUSE_CONFLICT_EXT,
         "the escalated transaction ended %d cause %s", end->tx_rsp.status, cause_name(end->tx_rsp.cause));
  OpP again = env.core.txop(0, OP_TXBEGIN, true);
  env.run_until([&] { return log.count(REQ_TOKEN_REL, ~uint64_t(0), abort_cycle, 1) == 1; }, 3 * kTimeout,
                "the resend of TOKEN_REL");
  env.run_until([&] { return env.home.token_holder() == kPhantomB; }, 400, "agent B to get the token");
  env.run(kTimeout);
  EXPECT(env, !again->done, "thread 0 escalated while agent B holds the token");
  env.home.agent_request(kPhantomB, REQ_TOKEN_REL, 0, env.cycle());
  env.wait(again, 4 * kTimeout);
  EXPECT(env, again->tx_rsp.status == TX_OK && env.ref.thread(0).escalated && env.home.token_holder() == kL1,
         "thread 0's TXBEGIN after B's release answered %d", again->tx_rsp.status);
  env.home.answer_rule = nullptr;
  env.do_store(0, a + 8, 0x10c);
  OpP commit = env.do_tx(0, OP_TXEND);
  EXPECT(env, commit->tx_rsp.status == TX_OK, "the second escalated transaction answered %d", commit->tx_rsp.status);
  env.wait_idle();
  env.run(2 * kTimeout);

  // A conflict is decided within 6 cycles of the snoop, and none decided
  // after the window gets RETRY
  const uint64_t window = last_retry - first_retry;
  printf("token_answer_lost: %llu RETRY answers to snoops sent over %llu cycles, %d TOKEN_REL sent, %d resent, "
         "%llu token grants\n",
         (unsigned long long)retries, (unsigned long long)window, log.count(REQ_TOKEN_REL, ~uint64_t(0), 0, 0),
         log.count(REQ_TOKEN_REL, ~uint64_t(0), 0, 1), (unsigned long long)env.home.stats().tokens_granted);
  EXPECT(env, retries > 0, "no snoop was answered RETRY, so the window was never exercised");
  EXPECT(env, window <= uint64_t(kRetryWindow) + 6, "snoops answered RETRY were sent %llu cycles apart, the window is %d",
         (unsigned long long)window, kRetryWindow);
  EXPECT(env, log.count(REQ_TOKEN_REL, ~uint64_t(0), 0, 1) == 1, "%d TOKEN_REL resends, one expected",
         log.count(REQ_TOKEN_REL, ~uint64_t(0), 0, 1));
  EXPECT(env, env.home.stats().tokens_granted == 3, "%llu token grants, 3 expected (L1, B, L1)",
         (unsigned long long)env.home.stats().tokens_granted);
  EXPECT(env, env.home.token_holder() < 0, "the token is still held at the end");
  env.per_cycle = nullptr;
  env.home.l1_escalated = nullptr;
}
