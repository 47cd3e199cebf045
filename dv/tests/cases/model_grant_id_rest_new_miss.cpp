// =============================================================================
// model_grant_id_rest_new_miss.cpp : new miss on an id resting after a resend
// =============================================================================
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x800f0000ull;
constexpr uint64_t kFiller = 0x80200000ull;
constexpr uint64_t kTimeout = 2000;

int id_of_line(const FabricLog& log, uint64_t line) {
  for (auto it = log.reqs.rbegin(); it != log.reqs.rend(); ++it)
    if (it->req.line == line && it->req.op == REQ_RD_SHARED) return it->req.id;
  return -1;
}

bool id_carries(const FabricLog& log, int id, uint64_t line) {
  for (auto it = log.reqs.rbegin(); it != log.reqs.rend(); ++it)
    if (it->req.id == id && it->req.op != REQ_COMP_ACK) return it->req.line == line;
  return false;
}

}  // namespace

// The RD_SHARED of X is answered after FAB_TIMEOUT, so it is resent. The
// original grant is delivered and X is installed, while the repeated grant
// is held. A snoop then takes X away and the L1 misses on X again. No new
// request may use the resting id before the repeated grant, delivered half a
// timeout after the first, has arrived, and one that does must carry the
// generation of the original grant it took. X leaves by a snoop rather than
// by an eviction, so that the new miss is of the same line.
STV_TEST(model_grant_id_rest_new_miss) {
  bring_up(env);
  set_timeout(env, kTimeout);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };
  const uint64_t x = kBase;
  const uint64_t line_x = line_of(x);

  // First miss on X, both of its grants held
  bool hold_x = true;
  env.home.answer_rule = [&](int id, int op, bool) {
    return op == REQ_RD_SHARED && hold_x && id_carries(log, id, line_x) ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };
  OpP first = env.core.load(0, x);
  env.run_until([&] { return log.count(REQ_RD_SHARED, line_x, 0, 1) == 1; }, 3 * kTimeout, "the resend of X");
  const int resting = id_of_line(log, line_x);
  const int resend_gen = log.last(REQ_RD_SHARED, line_x)->req.gen;
  env.run(40);
  EXPECT(env, env.home.held_answers(resting) == 2, "%d grants of X held, 2 expected", env.home.held_answers(resting));
  hold_x = false;

  // Original grant, then X is taken away
  const uint64_t released = env.cycle();
  env.home.release_answers(resting, 1);
  env.wait(first);
  const std::vector<SeenAnswer> got = log.answers_of(resting, released);
  EXPECT(env, !got.empty(), "the original grant of X never reached the L1");
  if (got.empty()) return;
  const uint64_t taken = got.front().cycle;
  const int taken_gen = got.front().gen;
  env.home.send_snoop_to_l1(SNP_INV, line_x, env.cycle());
  env.run(200);

  // New miss on X and one on another line
  const uint64_t again_from = env.cycle();
  OpP again = env.core.load(0, x + 8);
  OpP other_line = env.core.load(1, kFiller);
  env.run_until([&] { return env.cycle() >= taken + kTimeout / 2; }, kTimeout, "half a timeout");
  if (env.cycle() > taken + kTimeout / 2 + 50)
    STV_FAIL(env.cycle(), "the set-up took too long: the resting id was nearly free again");

  // Repeated grant
  const uint64_t repeat_from = env.cycle();
  env.home.release_answers(resting);
  env.run_until([&] { return !log.answers_of(resting, repeat_from).empty(); }, 200, "the repeated grant");
  const std::vector<SeenAnswer> repeated = log.answers_of(resting, repeat_from);
  const uint64_t other = repeated.empty() ? taken + kTimeout : repeated.front().cycle;
  env.run_until([&] { return log.count(REQ_RD_SHARED, line_x, again_from) > 0; }, 2 * kTimeout,
                "the new RD_SHARED of X");
  env.home.answer_rule = nullptr;
  env.wait(again);
  env.wait(other_line);
  env.wait_idle();
  env.per_cycle = nullptr;

  const SentReq* miss = log.last(REQ_RD_SHARED, line_x);
  const SentReq* filler = log.last(REQ_RD_SHARED, line_of(kFiller));
  printf("model_grant_id_rest_new_miss: id %d took its grant in cycle %llu, repeat in cycle %llu, new miss on id %d "
         "gen %d in cycle %llu, miss of another line sent %llu cycles after its load\n",
         resting, (unsigned long long)taken, (unsigned long long)other, miss ? miss->req.id : -1,
         miss ? miss->req.gen : -1, miss ? (unsigned long long)miss->cycle : 0ull,
         filler ? (unsigned long long)(filler->cycle - again_from) : 0ull);
  for (const auto& r : log.reqs) {
    if (r.cycle <= taken || r.req.id != resting || r.req.op == REQ_COMP_ACK) continue;
    EXPECT(env, r.cycle > other, "%s on resting id %d in cycle %llu, before the repeated grant in cycle %llu",
           req_name(r.req.op), resting, (unsigned long long)r.cycle, (unsigned long long)other);
    EXPECT(env, r.req.gen == taken_gen && taken_gen != resend_gen,
           "%s on id %d carries generation %d, the grant taken had %d and the resend %d", req_name(r.req.op), resting,
           r.req.gen, taken_gen, resend_gen);
  }
  EXPECT(env, again->ld_rsp.status == LD_OK, "the load of X after the new miss returned %s",
         status_name(again->ld_rsp.status));
}
