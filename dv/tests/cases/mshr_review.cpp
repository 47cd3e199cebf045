// =============================================================================
// mshr_review.cpp : Joins around the MSHR send stage and hand-over
// =============================================================================
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80380000ull;

}  // namespace

// A load misses, and a second access to the same line, a load of the other
// thread or a store of the same thread, is presented 0 to 5 cycles later.
// The second one meets the new MSHR in its allocation cycle, in the cycle
// between allocation and send, or after the REQ has left. Reads are granted
// shared. The line must be read exactly once, and a store that did not make
// the read unique must send one UPGRADE after the grant. Both accesses must
// complete with their data.
STV_TEST(mshr_join_before_send) {
  env.home.config().grant_e_alone = false;
  bring_up(env);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };

  int line_index = 0;
  for (int store = 0; store < 2 && !Log::get().stopped(); ++store) {
    for (int delay = 0; delay < 6 && !Log::get().stopped(); ++delay) {
      const uint64_t addr = kBase + 0x40 * uint64_t(line_index++);
      const uint64_t line = line_of(addr);
      const size_t from = log.reqs.size();
      OpP first = env.core.load(0, addr);
      env.run(uint64_t(delay));
      OpP second = store ? env.core.store(0, addr + 8, 0x5100 + uint64_t(delay)) : env.core.load(1, addr + 8);
      env.wait(first, 2000);
      env.wait(second, 2000);
      env.wait_idle();

      int reads = 0;
      int shared = 0;
      int upgrades = 0;
      for (size_t i = from; i < log.reqs.size(); ++i) {
        const FabReq& q = log.reqs[i].req;
        if (q.line != line || q.resend) continue;
        reads += q.op == REQ_RD_SHARED || q.op == REQ_RD_UNIQUE;
        shared += q.op == REQ_RD_SHARED;
        upgrades += q.op == REQ_UPGRADE;
      }
      const SentReq* sent = nullptr;
      for (size_t i = from; i < log.reqs.size(); ++i)
        if (log.reqs[i].req.line == line && !sent) sent = &log.reqs[i];
      printf("mshr_join_before_send: %s, accepted %lld cycles after the load, REQ %lld cycles after the load\n",
             store ? "store" : "load", (long long)(second->first_accept - first->first_accept),
             sent ? (long long)(sent->cycle - first->first_accept) : -1ll);
      EXPECT(env, reads == 1, "%s %d cycles after the load: the line was read %d times", store ? "store" : "load",
             delay, reads);
      EXPECT(env, upgrades == store * shared, "%s %d cycles after the load: %d UPGRADEs after %d RD_SHARED",
             store ? "store" : "load", delay, upgrades, shared);
      EXPECT(env, first->done && first->ld_rsp.status == LD_OK, "the first load returned %s",
             status_name(first->ld_rsp.status));
      EXPECT(env, second->done, "the second access did not complete");
    }
  }
  env.per_cycle = nullptr;
}

// A load misses and its grant is held. The grant is released in cycle R, and
// a second load to the line is presented in R - 4 to R + 8, so that it meets
// the MSHR before its data, in the cycle its beats arrive, in the cycle it
// hands the line over, or while the line waits for its install. The line must
// be requested once, and both loads must return its data.
STV_TEST(mshr_join_at_hand_over) {
  env.home.config().beat_swap = 0.0;
  bring_up(env);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };
  bool hold = true;
  env.home.answer_rule = [&](int, int op, bool repeat) {
    return op == REQ_RD_SHARED && !repeat && hold ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };

  int line_index = 0;
  for (int offset = -4; offset <= 8 && !Log::get().stopped(); ++offset) {
    const uint64_t addr = kBase + 0x4000 + 0x40 * uint64_t(line_index++);
    const uint64_t line = line_of(addr);
    hold = true;
    OpP first = env.core.load(0, addr);
    env.run_until([&] { return log.count(REQ_RD_SHARED, line) == 1; }, 200, "the RD_SHARED");
    const SentReq* sent = log.last(REQ_RD_SHARED, line);
    if (!sent) return;
    const int id = sent->req.id;
    env.run_until([&] { return env.home.held_answers(id) == 1; }, 200, "the held grant");
    env.run(10);

    const uint64_t release = env.cycle() + 4;
    OpP second;
    if (offset < 0) {
      env.run(uint64_t(4 + offset));
      second = env.core.load(1, addr + 8);
      env.run_until([&] { return env.cycle() == release; }, 10, "the release cycle");
      hold = false;
      env.home.release_answers(id, 1);
    } else {
      env.run(4);
      hold = false;
      env.home.release_answers(id, 1);
      env.run(uint64_t(offset));
      second = env.core.load(1, addr + 8);
    }
    env.wait(first, 2000);
    env.wait(second, 2000);
    env.wait_idle();
    const std::vector<SeenAnswer> beats = log.answers_of(id, release);
    printf("mshr_join_at_hand_over: second load accepted %lld cycles after the first beat\n",
           beats.empty() ? -99ll : (long long)second->first_accept - (long long)beats.front().cycle);
    EXPECT(env, log.count(REQ_RD_SHARED, line) == 1, "offset %d: the line was requested %d times", offset,
           log.count(REQ_RD_SHARED, line));
    EXPECT(env, first->done && first->ld_rsp.status == LD_OK && second->done && second->ld_rsp.status == LD_OK,
           "offset %d: the loads returned %s and %s", offset, status_name(first->ld_rsp.status),
           status_name(second->ld_rsp.status));
  }
  env.home.answer_rule = nullptr;
  env.per_cycle = nullptr;
}

// With REQ credits held, no COMP_ACK or other miss waiting and no writeback
// of the line, a load miss and a store miss accepted in cycle T must present
// their request in T+3, the earliest cycle that the misses section of the
// interface specification allows.
STV_TEST(mshr_miss_request_latency) {
  bring_up(env);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };
  env.wait_idle();

  for (int store = 0; store < 2 && !Log::get().stopped(); ++store) {
    const uint64_t addr = kBase + 0x8000 + 0x40 * uint64_t(store);
    const size_t from = log.reqs.size();
    OpP miss = store ? env.core.store(0, addr, 0x77) : env.core.load(0, addr);
    env.run_until([&] { return log.reqs.size() > from; }, 200, "the request");
    env.wait(miss, 2000);
    env.wait_idle();
    if (log.reqs.size() <= from) return;
    const SentReq& sent = log.reqs[from];
    const long long after = (long long)sent.cycle - (long long)miss->first_accept;
    printf("mshr_miss_request_latency: %s miss accepted in T, %s in T+%lld\n", store ? "store" : "load",
           req_name(sent.req.op), after);
    EXPECT(env, after == 3, "the %s miss presented its %s in T+%lld, T+3 expected", store ? "store" : "load",
           req_name(sent.req.op), after);
  }
  env.per_cycle = nullptr;
}
