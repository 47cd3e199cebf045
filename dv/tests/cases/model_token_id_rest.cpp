// =============================================================================
// model_token_id_rest.cpp : TOKEN_ACQ after a resent TOKEN_REL
// =============================================================================
#include "token_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x800e0000ull;
constexpr uint64_t kTimeout = 600;

}  // namespace

// Thread 0 leaves an escalated transaction with TXABORT, which keeps its abort
// count at 4, so its next constrained TXBEGIN escalates again at once. The
// COMP of TOKEN_REL is held past FAB_TIMEOUT, then delivered after the resend.
// In the first round the repeated COMP arrives half a timeout later, in the
// second it is lost. The next TOKEN_ACQ must wait for the repeated COMP or
// for FAB_TIMEOUT cycles, and must carry the generation of the COMP taken.
STV_TEST(model_token_id_rest) {
  token_bring_up(env, kTimeout);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };

  const uint64_t a = kBase;
  escalate(env, 0, a);

  for (int round = 0; round < 2 && !Log::get().stopped(); ++round) {
    const bool repeat_lost = round == 1;
    env.do_load(0, a + 8);
    env.home.answer_rule = [repeat_lost](int id, int op, bool repeat) {
      if (id != kFabIdToken || op != REQ_TOKEN_REL) return int(ANSWER_SEND);
      return repeat && repeat_lost ? int(ANSWER_LOSE) : int(ANSWER_HOLD);
    };

    // Release with the original COMP held
    const uint64_t start = env.cycle();
    OpP abort = env.do_tx(0, OP_TXABORT);
    EXPECT(env, abort->tx_rsp.status == TX_ABORTED, "round %d: TXABORT answered %d", round, abort->tx_rsp.status);
    env.run_until([&] { return log.count(REQ_TOKEN_REL, ~uint64_t(0), start, 1) == 1; }, 3 * kTimeout,
                  "the resend of TOKEN_REL");
    if (Log::get().stopped()) break;
    const int resend_gen = log.last(REQ_TOKEN_REL)->req.gen;
    env.run(40);

    // Original COMP delivered, escalation asked for at once
    const uint64_t released = env.cycle();
    env.home.release_answers(kFabIdToken, 1);
    env.run_until([&] { return !log.answers_of(kFabIdToken, released).empty(); }, 100, "the original COMP");
    const uint64_t taken = log.answers_of(kFabIdToken, released).front().cycle;
    const int taken_gen = log.answers_of(kFabIdToken, released).front().gen;
    OpP again = env.core.txop(0, OP_TXBEGIN, true);

    uint64_t other = 0;
    if (!repeat_lost) {
      env.run_until([&] { return env.cycle() >= taken + kTimeout / 2; }, kTimeout, "half a timeout");
      EXPECT(env, log.count(REQ_TOKEN_ACQ, ~uint64_t(0), start) == 0,
             "round %d: TOKEN_ACQ sent %llu cycles after the first answer, with the repeated COMP still out", round,
             (unsigned long long)(log.last(REQ_TOKEN_ACQ)->cycle - taken));
      env.home.release_answers(kFabIdToken);
      env.run_until([&] { return log.answers_of(kFabIdToken, released).size() >= 2; }, 100, "the repeated COMP");
      other = log.answers_of(kFabIdToken, released)[1].cycle;
    }
    env.wait(again, 4 * kTimeout);
    const SentReq* acq = log.last(REQ_TOKEN_ACQ);
    EXPECT(env, acq && acq->cycle > released, "round %d: no TOKEN_ACQ after the release", round);
    if (!acq) break;

    const uint64_t allowed = repeat_lost ? taken + kTimeout : other;
    printf("model_token_id_rest: round %d, first COMP taken in cycle %llu, %s, TOKEN_ACQ in cycle %llu gen %d\n",
           round, (unsigned long long)taken,
           repeat_lost ? "repeated COMP lost" : "repeated COMP half a timeout later",
           (unsigned long long)acq->cycle, acq->req.gen);
    EXPECT(env, repeat_lost ? acq->cycle >= allowed : acq->cycle > allowed,
           "round %d: TOKEN_ACQ in cycle %llu, before the id could be used again in cycle %llu", round,
           (unsigned long long)acq->cycle, (unsigned long long)allowed);
    EXPECT(env, acq->req.gen == taken_gen && taken_gen != resend_gen,
           "round %d: TOKEN_ACQ carries generation %d, the COMP taken had %d and the resend %d", round, acq->req.gen,
           taken_gen, resend_gen);
    EXPECT(env, again->tx_rsp.status == TX_OK && env.ref.thread(0).escalated && env.home.token_holder() == kL1,
           "round %d: the TXBEGIN after the release answered %d without the token", round, again->tx_rsp.status);
    clear_rules(env);
  }

  // Last escalated transaction commits and releases normally
  clear_rules(env);
  env.do_store(0, a, 0x7a11);
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "the last escalated transaction answered %d", end->tx_rsp.status);
  check_token_free(env, kTimeout);
}
