// =============================================================================
// fabric_late_repeat.cpp : late repeated answers and the next request on an id
// =============================================================================
#include <vector>

#include "token_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kTimeout = 100;
constexpr int kLatency = 20;
constexpr int kBurst = 8;

// Arrival of the repeated answer, in cycles after its resend left. The last
// one is the bound of the specification. A negative entry holds the repeat
// until the next request on the id has left, which the bound forbids and the
// earlier specification allowed.
constexpr int kBeyond = -1;
const std::vector<int> kDelays = {4, int(kTimeout / 2), int(kTimeout) - 1, int(kTimeout), kBeyond};

void setup(Env& env) {
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.home.config().beat_swap = 0.0;
  env.home.config().late_answer = 0.0;
  bring_up(env);
  env.ref.provoked.fabric = true;
  set_timeout(env, kTimeout);
}

const SentReq* resend_of(const FabricLog& log, int op, uint64_t from) {
  for (const auto& r : log.reqs)
    if (r.req.op == op && r.req.resend && r.cycle >= from) return &r;
  return nullptr;
}

// First new request on the id after the given cycle
const SentReq* next_on(const FabricLog& log, int id, uint64_t after) {
  for (const auto& r : log.reqs)
    if (r.req.id == id && !r.req.resend && r.req.op != REQ_COMP_ACK && r.cycle > after) return &r;
  return nullptr;
}

// Cycle of the last RSP or RDAT beat of the repeat, the first answer of the
// resend's generation after the resend
uint64_t repeat_arrival(const FabricLog& log, int id, int gen, uint64_t after) {
  int beats = 0;
  for (const auto& a : log.answers) {
    if (a.id != id || a.gen != gen || a.cycle <= after) continue;
    if (!a.data || ++beats == 2) return a.cycle;
  }
  return 0;
}

// Releases the held repeat so that its last part arrives delay cycles after
// the resend, one cycle per RSP or RDAT beat
void release_repeat(Env& env, int id, uint64_t resend, int delay, int parts) {
  env.run_until([&] { return env.cycle() + uint64_t(parts) > resend + uint64_t(delay); }, 2 * kTimeout,
                "the cycle of the repeated answer");
  EXPECT(env, env.home.release_answers(id, 1) == 1, "no repeated answer was held for id %d", id);
}

// Checks common to every round
void check_round(Env& env, const FabricLog& log, const char* kind, int delay, int id, const SentReq& resend) {
  const std::vector<SeenAnswer> answers = log.answers_of(id, resend.cycle + 1);
  const int taken_gen = answers.empty() ? -1 : answers.front().gen;
  const uint64_t repeat_at = repeat_arrival(log, id, resend.req.gen, resend.cycle);
  const SentReq* next = next_on(log, id, resend.cycle);
  EXPECT(env, taken_gen == !resend.req.gen, "%s: id %d took an answer of generation %d first, the original's expected",
         kind, id, taken_gen);
  const uint64_t offset = repeat_at ? repeat_at - resend.cycle : 0;
  printf("fabric_late_repeat %s: id %d resent in cycle %llu, first answer gen %d, repeat gen %d at +%llu, next "
         "request gen %d at +%lld\n",
         kind, id, (unsigned long long)resend.cycle, taken_gen, resend.req.gen, (unsigned long long)offset,
         next ? next->req.gen : -1, next ? (long long)(next->cycle - resend.cycle) : -1ll);
  EXPECT(env, repeat_at != 0, "%s: the repeated answer of id %d never arrived", kind, id);
  EXPECT(env, next != nullptr, "%s: no new request reached id %d after its rest", kind, id);
  if (!next || !repeat_at) return;
  if (delay == kBeyond) {
    EXPECT(env, next->cycle < repeat_at, "%s: the repeat arrived before the next request left, the case is not reached",
           kind);
  } else {
    EXPECT(env, offset <= kTimeout, "%s: the repeat arrived %llu cycles after the resend, past the bound", kind,
           (unsigned long long)offset);
    EXPECT(env, next->cycle > repeat_at,
           "%s: id %d carried a new request in cycle %llu, before the repeat it still waited for arrived in %llu",
           kind, id, (unsigned long long)next->cycle, (unsigned long long)repeat_at);
  }
  EXPECT(env, next->req.gen == taken_gen, "%s: the next request on id %d carries generation %d, the answer taken had %d",
         kind, id, next->req.gen, taken_gen);
}

}  // namespace

// A load miss is resent after FAB_TIMEOUT with both of its grants held. The
// original grant is delivered at once and the repeated grant at each delay
// of the sweep. Loads to other lines are issued one per cycle around the end
// of the rest, so a new miss takes the id in the first cycle it is free. In
// the last round the repeat is held until that miss has left and is
// delivered ahead of its own grant. Every load must return its own line's
// data.
STV_TEST(fabric_late_repeat_read) {
  setup(env);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };

  uint64_t base = 0x80500000ull;
  for (int delay : kDelays) {
    if (Log::get().stopped()) break;
    const uint64_t first = base;
    const uint64_t start = env.cycle();

    // Both grants of the first line held
    int id = -1;
    bool hold_next = false;
    env.home.answer_rule = [&](int rid, int op, bool repeat) {
      if (id < 0 && op == REQ_RD_SHARED) return int(ANSWER_HOLD);
      if (rid == id && repeat) return int(ANSWER_HOLD);
      if (rid == id && hold_next) return int(ANSWER_HOLD);
      return int(ANSWER_SEND);
    };
    OpP load = env.core.load(0, first);
    env.run_until([&] { return resend_of(log, REQ_RD_SHARED, start) != nullptr; }, 3 * kTimeout, "the resend");
    const SentReq* resend_ptr = resend_of(log, REQ_RD_SHARED, start);
    if (!resend_ptr) break;
    const SentReq resend = *resend_ptr;
    id = resend.req.id;
    env.run_until([&] { return env.home.held_answers(id) == 2; }, 100, "both grants held");

    // Original grant now
    env.home.release_answers(id, 1);
    hold_next = delay == kBeyond;

    // Misses around the end of the rest
    const uint64_t rest_end = delay == kBeyond ? resend.cycle + kTimeout : resend.cycle + uint64_t(delay);
    std::vector<OpP> burst;
    env.run_until([&] { return env.cycle() + 3 >= rest_end; }, 2 * kTimeout, "the end of the rest");
    bool released = false;
    for (int k = 0; k < kBurst; ++k) {
      if (delay != kBeyond && !released && env.cycle() + 2 > resend.cycle + uint64_t(delay)) {
        EXPECT(env, env.home.release_answers(id, 1) == 1, "no repeated grant was held for id %d", id);
        released = true;
      }
      burst.push_back(env.core.load(k & 1, base + 0x1000 * uint64_t(k + 1) + 0x40));
      env.run(1);
    }
    if (delay != kBeyond && !released) release_repeat(env, id, resend.cycle, delay, 2);

    // Beyond the bound: the repeat goes out once the next miss has left
    if (delay == kBeyond) {
      env.run_until([&] { return next_on(log, id, resend.cycle) != nullptr; }, 2 * kTimeout, "the next miss on the id");
      env.run(4);
      EXPECT(env, env.home.release_answers(id, 1) == 1, "no repeated grant was held for id %d", id);
      env.run(30);
      hold_next = false;
      env.home.release_answers(id);
    }

    env.wait(load, 2000);
    for (auto& op : burst) env.wait(op, 2000);
    clear_rules(env);
    env.wait_idle();
    for (size_t k = 0; k < burst.size(); ++k)
      EXPECT(env, burst[k]->ld_rsp.status == LD_OK, "read, delay %d: burst load %zu returned %s", delay, k,
             status_name(burst[k]->ld_rsp.status));
    EXPECT(env, load->ld_rsp.status == LD_OK, "read, delay %d: the first load returned %s", delay,
           status_name(load->ld_rsp.status));

    char kind[40];
    snprintf(kind, sizeof kind, "read, delay %d", delay);
    check_round(env, log, kind, delay, id, resend);
    base += 0x40000;
  }
  env.per_cycle = nullptr;
}

// A clean copy's COMP is held with its repeat, so the copy is resent. The
// original COMP frees the entry, and the copy of a second line takes the
// entry and waits for the id. The repeated COMP arrives at each delay of the
// sweep. In the last round it is held until the second copy has left and is
// delivered with the second copy's own COMP held, and a third copy is then
// made. The second copy's id must carry nothing until its own COMP, and
// memory must hold each line's committed data.
STV_TEST(fabric_late_repeat_writeback) {
  setup(env);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };

  uint64_t base = 0x80600000ull;
  uint64_t value = 0x1a7e000000000000ull;
  for (int delay : kDelays) {
    if (Log::get().stopped()) break;
    const uint64_t addr[3] = {base, base + 0x2040, base + 0x4080};
    uint64_t data[3];
    for (int i = 0; i < 3; ++i) {
      data[i] = ++value;
      env.do_store(0, addr[i], data[i]);
    }
    env.wait_idle();
    const uint64_t start = env.cycle();

    int id = -1;
    bool hold_next = false;
    env.home.answer_rule = [&](int rid, int op, bool repeat) {
      if (id < 0 && op == REQ_WB_KEEP_EXCL) return int(ANSWER_HOLD);
      if (rid == id && repeat) return int(ANSWER_HOLD);
      if (rid == id && hold_next) return int(ANSWER_HOLD);
      return int(ANSWER_SEND);
    };

    // First copy, resent
    env.do_tx(0, OP_TXBEGIN);
    OpP first = env.core.store(0, addr[0], 1);
    env.run_until([&] { return resend_of(log, REQ_WB_KEEP_EXCL, start) != nullptr; }, 3 * kTimeout, "the resend");
    const SentReq* resend_ptr = resend_of(log, REQ_WB_KEEP_EXCL, start);
    if (!resend_ptr) break;
    const SentReq resend = *resend_ptr;
    id = resend.req.id;
    env.run_until([&] { return env.home.held_answers(id) == 2; }, 100, "both COMPs held");

    // Original COMP now, then the second copy
    env.home.release_answers(id, 1);
    hold_next = delay == kBeyond;
    env.wait(first, 1000);
    env.run(4);
    OpP second = env.core.store(0, addr[1], 2);

    if (delay != kBeyond) {
      release_repeat(env, id, resend.cycle, delay, 1);
    } else {
      env.run_until([&] { return next_on(log, id, resend.cycle) != nullptr; }, 2 * kTimeout, "the second copy");
      env.run(4);
      EXPECT(env, env.home.release_answers(id, 1) == 1, "no repeated COMP was held for id %d", id);
      env.run(4);
      OpP third = env.core.store(0, addr[2], 3);
      env.run(40);
      const SentReq* next = next_on(log, id, resend.cycle);
      const SentReq* after = next ? next_on(log, id, next->cycle) : nullptr;
      EXPECT(env, after == nullptr, "writeback: id %d carried %s in cycle %llu while its copy still waited for its COMP",
             id, after ? req_name(after->req.op) : "", after ? (unsigned long long)after->cycle : 0ull);
      hold_next = false;
      env.home.release_answers(id);
      env.wait(third, 2000);
    }
    env.wait(second, 2000);
    env.do_tx(0, OP_TXEND);
    clear_rules(env);
    env.wait_idle();

    char kind[40];
    snprintf(kind, sizeof kind, "writeback, delay %d", delay);
    check_round(env, log, kind, delay, id, resend);
    const int copies = delay == kBeyond ? 3 : 2;
    for (int i = 0; i < copies; ++i) {
      const uint64_t word = env.home.memory(line_of(addr[i])).word[0];
      EXPECT(env, word == data[i], "%s: memory of line 0x%llx holds 0x%llx, 0x%llx expected", kind,
             (unsigned long long)line_of(addr[i]), (unsigned long long)word, (unsigned long long)data[i]);
    }
    base += 0x40000;
  }
  env.per_cycle = nullptr;
}

// Thread 0 leaves an escalated transaction with TXABORT, and the COMP of its
// TOKEN_REL is held with its repeat, so the release is resent. The original
// COMP is delivered, agent B takes the token, and thread 0 asks for it again
// at once, so its TOKEN_ACQ leaves in the first cycle the id is free. The
// repeated COMP arrives at each delay of the sweep, or after the TOKEN_ACQ in
// the last round. No thread may run escalated while agent B holds the token.
STV_TEST(fabric_late_repeat_token) {
  token_bring_up(env, kTimeout);
  env.ref.provoked.fabric = true;
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };

  const uint64_t a = 0x80700000ull;
  escalate(env, 0, a);
  for (int delay : kDelays) {
    if (Log::get().stopped()) break;
    env.do_load(0, a + 8);
    env.home.answer_rule = [](int id, int op, bool) {
      return id == kFabIdToken && op == REQ_TOKEN_REL ? int(ANSWER_HOLD) : int(ANSWER_SEND);
    };

    // Release resent with both COMPs held
    const uint64_t start = env.cycle();
    env.do_tx(0, OP_TXABORT);
    env.run_until([&] { return resend_of(log, REQ_TOKEN_REL, start) != nullptr; }, 3 * kTimeout, "the resend");
    const SentReq* resend_ptr = resend_of(log, REQ_TOKEN_REL, start);
    if (!resend_ptr) break;
    const SentReq resend = *resend_ptr;
    env.run_until([&] { return env.home.held_answers(kFabIdToken) == 2; }, 100, "both COMPs held");

    // Agent B asks, the original COMP arrives, and thread 0 asks again
    env.home.agent_request(kPhantomB, REQ_TOKEN_ACQ, 0, env.cycle());
    env.home.release_answers(kFabIdToken, 1);
    env.run(4);
    OpP again = env.core.txop(0, OP_TXBEGIN, true);

    if (delay != kBeyond) {
      release_repeat(env, kFabIdToken, resend.cycle, delay, 1);
      env.run_until([&] { return next_on(log, kFabIdToken, resend.cycle) != nullptr; }, 2 * kTimeout,
                    "the TOKEN_ACQ");
    } else {
      env.run_until([&] { return next_on(log, kFabIdToken, resend.cycle) != nullptr; }, 2 * kTimeout,
                    "the TOKEN_ACQ");
      env.run(4);
      EXPECT(env, env.home.release_answers(kFabIdToken, 1) == 1, "no repeated COMP was held");
    }
    env.run(40);
    EXPECT(env, env.home.token_holder() == kPhantomB, "token, delay %d: agent B does not hold the token", delay);
    EXPECT(env, !(again->done && env.ref.thread(0).escalated),
           "token, delay %d: thread 0 runs escalated while agent B holds the token", delay);

    // Agent B releases and thread 0 gets the token
    env.home.agent_request(kPhantomB, REQ_TOKEN_REL, 0, env.cycle());
    env.wait(again, 4 * kTimeout);
    EXPECT(env, again->tx_rsp.status == TX_OK && env.ref.thread(0).escalated && env.home.token_holder() == kL1,
           "token, delay %d: the TXBEGIN after agent B's release answered %d without the token", delay,
           again->tx_rsp.status);
    clear_rules(env);

    char kind[40];
    snprintf(kind, sizeof kind, "token, delay %d", delay);
    check_round(env, log, kind, delay, kFabIdToken, resend);
  }

  // Last escalated transaction commits and releases normally
  clear_rules(env);
  env.do_store(0, a, 0x7a11);
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "the last escalated transaction answered %d", end->tx_rsp.status);
  check_token_free(env, kTimeout);
}
