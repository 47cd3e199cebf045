// =============================================================================
// fabric_beyond_bound.cpp : repeated answers that arrive past the home bound
// =============================================================================
#include <cstdio>
#include <vector>

#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kTimeout = 100;
constexpr int kLatency = 20;
constexpr int kBurst = 8;
constexpr int kCreditEaters = 8;

void setup(Env& env) {
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.home.config().beat_swap = 0.0;
  env.home.config().late_answer = 0.0;
  bring_up(env);
  env.ref.provoked.fabric = true;
  set_timeout(env, kTimeout);
}

const SentReq* resend_on(const FabricLog& log, int id, uint64_t from) {
  for (const auto& r : log.reqs)
    if (r.req.id == id && r.req.resend && r.cycle >= from) return &r;
  return nullptr;
}

const SentReq* first_resend(const FabricLog& log, int op, uint64_t from) {
  for (const auto& r : log.reqs)
    if (r.req.op == op && r.req.resend && r.cycle >= from) return &r;
  return nullptr;
}

const SentReq* next_on(const FabricLog& log, int id, uint64_t after) {
  for (const auto& r : log.reqs)
    if (r.req.id == id && !r.req.resend && r.req.op != REQ_COMP_ACK && r.cycle > after) return &r;
  return nullptr;
}

// The first miss P is resent with both of its grants held, and the original
// grant is then delivered. Misses to other lines follow around the end of the
// id's rest until one of them, Q, takes the id. Every answer on the id after
// P's original grant is held. Returns P's resend, and Q's request in `next`.
bool stale_repeat_setup(Env& env, FabricLog& log, uint64_t base, int& id, SentReq& resend, SentReq& next,
                        std::vector<OpP>& loads) {
  const uint64_t start = env.cycle();
  env.home.answer_rule = [&id](int rid, int op, bool) {
    if (id < 0 && op == REQ_RD_SHARED) return int(ANSWER_HOLD);
    return rid == id ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };
  loads.push_back(env.core.load(0, base));
  env.run_until([&] { return first_resend(log, REQ_RD_SHARED, start) != nullptr; }, 3 * kTimeout, "P's resend");
  const SentReq* r = first_resend(log, REQ_RD_SHARED, start);
  if (!r) return false;
  resend = *r;
  id = resend.req.id;
  env.run_until([&] { return env.home.held_answers(id) == 2; }, 100, "both grants of P held");
  env.home.release_answers(id, 1);

  env.run_until([&] { return env.cycle() + 3 >= resend.cycle + kTimeout; }, 2 * kTimeout, "the end of the rest");
  for (int k = 0; k < kBurst && !next_on(log, id, resend.cycle); ++k) {
    loads.push_back(env.core.load(k & 1, base + 0x1000 * uint64_t(k + 1) + 0x40));
    env.run(1);
  }
  env.run_until([&] { return next_on(log, id, resend.cycle) != nullptr; }, 2 * kTimeout, "Q on P's id");
  const SentReq* q = next_on(log, id, resend.cycle);
  if (!q) return false;
  next = *q;
  return true;
}

// The held answers of the id are released `hold` cycles after the REQ
// credits return
void finish(Env& env, const std::vector<OpP>& loads, int id, const char* kind, uint64_t hold) {
  env.home.config().hold_req_credits = false;
  env.run(hold);
  env.home.answer_rule = nullptr;
  env.home.release_answers(id);
  for (const OpP& op : loads) env.wait(op, 4000);
  clear_rules(env);
  env.wait_idle();
  env.per_cycle = nullptr;
  if (Log::get().stopped()) return;
  for (size_t k = 0; k < loads.size(); ++k) {
    const OpP& op = loads[k];
    const uint64_t want = env.serial.committed(word_addr(op->ld.addr));
    EXPECT(env, op->done, "%s: load %zu of 0x%llx was never answered", kind, k, (unsigned long long)op->ld.addr);
    EXPECT(env, !op->done || (op->ld_rsp.status == LD_OK && op->ld_rsp.data == want),
           "%s: load %zu of 0x%llx returned %s 0x%llx, the line holds 0x%llx", kind, k,
           (unsigned long long)op->ld.addr, status_name(op->ld_rsp.status), (unsigned long long)op->ld_rsp.data,
           (unsigned long long)want);
  }
}

}  // namespace

// P's repeated grant is held past the bound of the home node, until the next
// request Q on its id has itself been resent, and then delivered. The repeat
// carries P's line and the generation of Q's resend. Q's own grants follow.
// Every load must return its own line's data.
STV_TEST(fabric_beyond_bound_resent_next) {
  setup(env);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };
  int id = -1;
  SentReq resend{}, next{};
  std::vector<OpP> loads;
  if (!stale_repeat_setup(env, log, 0x80f80000ull, id, resend, next, loads)) return;

  // Q times out and is resent, then P's repeat arrives
  env.run_until([&] { return resend_on(log, id, next.cycle + 1) != nullptr; }, 3 * kTimeout, "Q's resend");
  const SentReq* q_resend = resend_on(log, id, next.cycle + 1);
  if (!q_resend) return;
  env.run(4);
  EXPECT(env, env.home.release_answers(id, 1) == 1, "P's repeat was not held");
  printf("fabric_beyond_bound_resent_next: id %d, P resent in cycle %llu (gen %d), Q sent in %llu (gen %d) and "
         "resent in %llu (gen %d), P's repeat released in %llu\n",
         id, (unsigned long long)resend.cycle, resend.req.gen, (unsigned long long)next.cycle, next.req.gen,
         (unsigned long long)q_resend->cycle, q_resend->req.gen, (unsigned long long)env.cycle());
  EXPECT(env, q_resend->req.gen == resend.req.gen,
         "Q's resend carries generation %d and P's repeat %d, so the case is not reached", q_resend->req.gen,
         resend.req.gen);
  env.run(40);
  finish(env, loads, id, "repeat after Q's resend", 2 * kTimeout);
}

// As above, but Q's resend is kept from leaving, because the home node
// returns no REQ credit and other misses take the credits the L1 holds. P's
// repeat, of the generation that Q's resend will carry, arrives while Q has
// not been resent. Every load must return its own line's data.
STV_TEST(fabric_beyond_bound_before_resend) {
  setup(env);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };
  int id = -1;
  SentReq resend{}, next{};
  std::vector<OpP> loads;
  if (!stale_repeat_setup(env, log, 0x80fc0000ull, id, resend, next, loads)) return;

  // No credit for Q's resend
  env.home.config().hold_req_credits = true;
  for (int k = 0; k < kCreditEaters; ++k) {
    loads.push_back(env.core.load(k & 1, 0x80fe0000ull + 0x1000 * uint64_t(k) + 0x80));
    env.run(1);
  }
  env.run_until([&] { return env.cycle() > next.cycle + kTimeout + 8; }, 3 * kTimeout, "Q's timeout");
  const bool waiting = resend_on(log, id, next.cycle + 1) == nullptr;
  EXPECT(env, waiting, "Q's resend left although no REQ credit was returned, so the case is not reached");
  EXPECT(env, env.home.release_answers(id, 1) == 1, "P's repeat was not held");
  printf("fabric_beyond_bound_before_resend: id %d, P resent in cycle %llu (gen %d), Q sent in %llu (gen %d), P's "
         "repeat released in %llu with Q's resend waiting for a credit\n",
         id, (unsigned long long)resend.cycle, resend.req.gen, (unsigned long long)next.cycle, next.req.gen,
         (unsigned long long)env.cycle());
  env.run(40);

  // Q's own answers follow its resend before its second timeout
  finish(env, loads, id, "repeat before Q's resend", 16);
}
