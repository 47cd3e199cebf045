// =============================================================================
// fabric_boundary.cpp : Timeouts at the registered fabric boundary
// =============================================================================
#include <vector>

#include "case_tools.h"
#include "env.h"
#include "fabric_steps.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x800c0000ull;
constexpr int kLatency = 40;
constexpr uint64_t kLongTimeout = 4096;

// Writeback requests and their answers as seen at the ports
struct WbEvents {
  struct Req {
    uint64_t cycle = 0;
    int id = -1;
    uint64_t line = 0;
    bool resend = false;
    bool found() const { return id >= 0; }
  };
  struct Rsp {
    uint64_t cycle;
    int id;
  };
  std::vector<Req> reqs;
  std::vector<Rsp> rsps;

  Req first_req(uint64_t line) const {
    for (const auto& r : reqs)
      if (!r.resend && r.line == line) return r;
    return Req();
  }
  Req resend(int id, uint64_t after) const {
    for (const auto& r : reqs)
      if (r.resend && r.id == id && r.cycle > after) return r;
    return Req();
  }
  // The n-th answer on id after the given cycle, 0 when there is none
  uint64_t answer(int id, uint64_t after, size_t n = 0) const {
    for (const auto& a : rsps)
      if (a.id == id && a.cycle > after && n-- == 0) return a.cycle;
    return 0;
  }
};

void watch(Env& env, WbEvents& events) {
  env.per_cycle = [&env, &events](uint64_t c) {
    const int op = env.out_.req.op;
    if (env.out_.req_valid && (op == REQ_WB_FULL || op == REQ_WB_KEEP_EXCL || op == REQ_WB_KEEP_SHARED))
      events.reqs.push_back({c, env.out_.req.id, env.out_.req.line, env.out_.req.resend != 0});
    if (env.in_.rsp_valid && env.in_.rsp.id >= kFabIdWbBase && env.in_.rsp.id < kFabIdToken)
      events.rsps.push_back({c, env.in_.rsp.id});
  };
}

void set_timeout(Env& env, uint64_t timeout) {
  env.apb_write(reg::kFabTimeout, uint32_t(timeout));
  env.home.config().fab_timeout = timeout;
}

// The thread's transactional store to a dirty line sends its clean copy
WbEvents::Req clean_copy(Env& env, WbEvents& events, uint64_t addr, uint64_t value) {
  env.do_store(0, addr, value);
  env.run_until([&] { return events.first_req(line_of(addr)).found(); }, 2000, "the clean copy's request");
  return events.first_req(line_of(addr));
}

}  // namespace

// A writeback's RSP_COMP reaches the port in the last cycle of its timeout,
// one cycle before it, and one cycle after it. The first two must stop the
// timer from the input flop, so nothing is resent. In the third the resend
// leaves while the answer is in the input flop. The COMP frees the entry, a
// clean copy of another line takes its data row and id, and that id must not
// carry a request until the resend's repeated answer or one timeout has
// passed. Memory must then hold each line's own data.
STV_TEST(fabric_resend_comp_boundary) {
  bring_up(env);
  env.ref.provoked.fabric = true;
  env.apb_write(reg::kCtrl, 0);
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.home.config().late_answer = 0.0;
  set_timeout(env, kLongTimeout);

  const int kLines = 5;
  uint64_t addr[kLines];
  uint64_t value[kLines];
  for (int i = 0; i < kLines; ++i) {
    addr[i] = kBase + 0x40 * uint64_t(i);
    value[i] = 0x5eed000000000000ull | uint64_t(i);
    env.do_store(0, addr[i], value[i]);
  }
  for (int t = 0; t < 2; ++t) {
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();

  WbEvents events;
  watch(env, events);

  // Answer time of a clean copy with the timer far away
  env.do_tx(0, OP_TXBEGIN);
  const WbEvents::Req probe = clean_copy(env, events, addr[0], 1);
  env.do_tx(0, OP_TXEND);
  env.wait_idle();
  if (!probe.found()) return;
  const uint64_t probe_answer = events.answer(probe.id, probe.cycle);
  EXPECT(env, probe_answer != 0, "the probe copy of id %d was never answered", probe.id);
  if (Log::get().stopped()) return;
  const uint64_t delay = probe_answer - probe.cycle;
  printf("fabric_resend_comp_boundary: a clean copy is answered %llu cycles after its request\n",
         (unsigned long long)delay);

  // Answer in the last cycle of the timeout, then one cycle before it
  const uint32_t timeouts0 = read(env, reg::cnt_err(reg::kFabTimeoutClass));
  for (int round = 0; round < 2; ++round) {
    const uint64_t timeout = delay + uint64_t(round);
    set_timeout(env, timeout);
    env.do_tx(0, OP_TXBEGIN);
    const WbEvents::Req q = clean_copy(env, events, addr[1 + round], 2);
    env.do_tx(0, OP_TXEND);
    env.wait_idle();
    env.run(4 * timeout);
    if (!q.found()) return;
    const uint64_t answered = events.answer(q.id, q.cycle);
    EXPECT(env, answered == q.cycle + timeout - uint64_t(round),
           "round %d: the COMP of id %d arrived %llu cycles after its request, %llu intended", round, q.id,
           (unsigned long long)(answered - q.cycle), (unsigned long long)(timeout - uint64_t(round)));
    const WbEvents::Req r = events.resend(q.id, q.cycle);
    EXPECT(env, !r.found(), "round %d: id %d was resent %llu cycles after its request although its COMP arrived "
                              "%llu cycles after it (FAB_TIMEOUT %llu)",
           round, q.id, (unsigned long long)(r.found() ? r.cycle - q.cycle : 0),
           (unsigned long long)(answered - q.cycle), (unsigned long long)timeout);
  }
  const uint32_t timeouts1 = read(env, reg::cnt_err(reg::kFabTimeoutClass));
  EXPECT(env, timeouts1 == timeouts0, "FAB_TIMEOUT counted %u with every answer inside its timeout",
         timeouts1 - timeouts0);
  if (Log::get().stopped()) return;

  // Answer one cycle after the timeout: the resend meets it in the input flop
  const uint64_t timeout = delay - 1;
  set_timeout(env, timeout);
  env.do_tx(0, OP_TXBEGIN);
  const WbEvents::Req first = clean_copy(env, events, addr[3], 3);
  if (!first.found()) return;
  const int id = first.id;
  const uint64_t sent = first.cycle;
  env.run_until([&] { return events.answer(id, sent) != 0; }, 4 * timeout, "the first COMP");
  const uint64_t answered = events.answer(id, sent);

  // The entry is free again, and the next copy takes its row
  const WbEvents::Req reuse = clean_copy(env, events, addr[4], 4);
  env.do_tx(0, OP_TXEND);
  env.wait_idle();
  env.run(4 * timeout);
  if (!reuse.found() || !answered) return;
  const WbEvents::Req r = events.resend(id, sent);
  const uint64_t repeated = events.answer(id, sent, 1);
  printf("fabric_resend_comp_boundary: COMP %llu, resend %llu, repeated COMP %llu and reuse %llu cycles after "
         "the request, FAB_TIMEOUT %llu\n",
         (unsigned long long)(answered - sent), (unsigned long long)(r.found() ? r.cycle - sent : 0),
         (unsigned long long)(repeated ? repeated - sent : 0), (unsigned long long)(reuse.cycle - sent),
         (unsigned long long)timeout);
  EXPECT(env, answered == sent + timeout + 1, "the COMP of id %d arrived %llu cycles after its request, %llu intended",
         id, (unsigned long long)(answered - sent), (unsigned long long)(timeout + 1));
  EXPECT(env, r.found(), "id %d was not resent with its COMP one cycle past FAB_TIMEOUT", id);
  EXPECT(env, !r.found() || r.cycle >= sent + timeout + 3, "id %d was resent %llu cycles after its request, at least %llu "
                                                      "expected",
         id, (unsigned long long)(r.found() ? r.cycle - sent : 0), (unsigned long long)(timeout + 3));
  EXPECT(env, reuse.id == id, "the second copy took id %d, not the freed id %d, so the row was not reused",
         reuse.id, id);
  EXPECT(env, repeated == 0 || reuse.cycle > repeated || reuse.cycle >= answered + timeout,
         "id %d carried a new request %llu cycles after its COMP, before the repeated COMP at %llu",
         id, (unsigned long long)(reuse.cycle - answered), (unsigned long long)(repeated - answered));
  // The second copy is answered as late as the first, so it is resent too
  const uint32_t timeouts2 = read(env, reg::cnt_err(reg::kFabTimeoutClass));
  uint32_t resends = 0;
  for (const auto& q : events.reqs) resends += q.resend && q.cycle > sent;
  EXPECT(env, timeouts2 - timeouts1 == resends, "FAB_TIMEOUT counted %u for %u resends", timeouts2 - timeouts1,
         resends);

  // Every copy carried its own line's committed data
  env.per_cycle = nullptr;
  set_timeout(env, kLongTimeout);
  for (int i = 0; i < kLines; ++i) {
    const uint64_t held = env.home.memory(line_of(addr[i])).word[0];
    EXPECT(env, held == value[i], "memory of line 0x%llx holds 0x%llx, its copy carried 0x%llx expected",
           (unsigned long long)line_of(addr[i]), (unsigned long long)held, (unsigned long long)value[i]);
  }
}

// The L1 holds one REQ credit. A clean copy's COMP is held past its timeout
// and the credit returned for the copy is withheld, so the resend waits. The
// COMP is then delivered and frees the entry, and the credit stays withheld
// for one more timeout while a second copy takes the freed entry and its id.
// When the credit comes, the resend leaves first. The second copy must not
// leave until the home node's repeated COMP for the resend has arrived or one
// timeout has passed since the resend, and memory must hold each line's data.
STV_TEST(fabric_wb_resend_after_rest) {
  constexpr uint64_t kTimeout = 100;
  env.home.config().req_credits = 1;
  bring_up(env);
  env.ref.provoked.fabric = true;
  env.apb_write(reg::kCtrl, 0);
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.home.config().late_answer = 0.0;
  set_timeout(env, kLongTimeout);

  const int kLines = 2;
  uint64_t addr[kLines];
  uint64_t value[kLines];
  for (int i = 0; i < kLines; ++i) {
    addr[i] = kBase + 0x2000 + 0x40 * uint64_t(i);
    value[i] = 0x7e57000000000000ull | uint64_t(i);
    env.do_store(0, addr[i], value[i]);
  }
  for (int t = 0; t < 2; ++t) {
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();
  set_timeout(env, kTimeout);

  // Credit gate on the REQ channel
  WbEvents events;
  CreditGate gate;
  bool armed = true;
  env.per_cycle = [&](uint64_t c) {
    const int op = env.out_.req.op;
    if (env.out_.req_valid && (op == REQ_WB_FULL || op == REQ_WB_KEEP_EXCL || op == REQ_WB_KEEP_SHARED))
      events.reqs.push_back({c, env.out_.req.id, env.out_.req.line, env.out_.req.resend != 0});
    if (env.in_.rsp_valid && env.in_.rsp.id >= kFabIdWbBase && env.in_.rsp.id < kFabIdToken)
      events.rsps.push_back({c, env.in_.rsp.id});
    if (armed && !gate.closed && events.first_req(line_of(addr[0])).found()) {
      gate.closed = true;
      armed = false;
    }
    gate.step(env, c);
  };

  // First copy, its COMP held past the timeout
  bool held = false;
  hold_first(env, REQ_WB_KEEP_EXCL, held);
  env.do_tx(0, OP_TXBEGIN);
  const WbEvents::Req first = clean_copy(env, events, addr[0], 1);
  if (!first.found()) return;
  const int id = first.id;
  const uint64_t sent = first.cycle;
  env.run_until([&] { return env.cycle() >= sent + kTimeout + 8; }, 2 * kTimeout, "the timeout");
  EXPECT(env, gate.closed && gate.owed > 0, "the REQ credit was never withheld");
  EXPECT(env, !events.resend(id, sent).found(), "the resend of id %d left without a credit", id);

  // COMP delivered, the entry is free, and a second copy takes it
  EXPECT(env, env.home.release_answers(id, 1) == 1, "no COMP was held for id %d", id);
  env.run_until([&] { return events.answer(id, sent) != 0; }, 4 * kTimeout, "the first COMP");
  const uint64_t answered = events.answer(id, sent);
  OpP store = env.core.store(0, addr[1], 2);
  env.run_until([&] { return env.cycle() >= answered + kTimeout + 20; }, 2 * kTimeout, "one timeout after the COMP");

  // Credit back: the resend, then the second copy
  gate.closed = false;
  env.wait(store, 4000);
  env.do_tx(0, OP_TXEND);
  env.home.answer_rule = nullptr;
  env.wait_idle();
  env.run(4 * kTimeout);
  const WbEvents::Req resend = events.resend(id, sent);
  const WbEvents::Req reuse = events.first_req(line_of(addr[1]));
  const uint64_t repeated = resend.found() ? events.answer(id, resend.cycle) : 0;
  printf("fabric_wb_resend_after_rest: id %d sent %llu, COMP %llu, resend %llu, repeated COMP %llu, second copy "
         "on id %d at %llu\n",
         id, (unsigned long long)sent, (unsigned long long)answered,
         (unsigned long long)(resend.found() ? resend.cycle : 0), (unsigned long long)repeated, reuse.id,
         (unsigned long long)(reuse.found() ? reuse.cycle : 0));
  EXPECT(env, reuse.found(), "the second copy was never sent");
  if (reuse.found() && reuse.id == id && resend.found())
    EXPECT(env, (repeated != 0 && reuse.cycle > repeated) || reuse.cycle >= resend.cycle + kTimeout,
           "id %d carried the second copy in cycle %llu, %llu cycles after its resend and before the repeated COMP",
           id, (unsigned long long)reuse.cycle, (unsigned long long)(reuse.cycle - resend.cycle));

  // Each copy carried its own line's committed data
  env.per_cycle = nullptr;
  set_timeout(env, kLongTimeout);
  for (int i = 0; i < kLines; ++i) {
    const uint64_t held_word = env.home.memory(line_of(addr[i])).word[0];
    EXPECT(env, held_word == value[i], "memory of line 0x%llx holds 0x%llx, its copy carried 0x%llx expected",
           (unsigned long long)line_of(addr[i]), (unsigned long long)held_word, (unsigned long long)value[i]);
  }
}
