// =============================================================================
// fabric_review.cpp : Resends, credits, snoops and reset at the fabric port
// =============================================================================
#include <algorithm>

#include "fabric_steps.h"
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kFirst = 0x80340000ull;
constexpr uint64_t kSecond = 0x80344000ull;
constexpr uint64_t kTimeout = 100;

}  // namespace

// The L1 holds one REQ credit. A miss on the first line is sent, and the
// credit returned for it is withheld, so its timeout resend cannot leave.
// The original grant is then delivered after the timeout, and the resend
// stays pending. The credit is withheld until FAB_TIMEOUT cycles after the
// grant, and a miss on a second line waits on the same MSHR. When the credit
// comes, the resend leaves and the home node repeats the kept grant with the
// resend's generation. The second line's request on that id must not be
// outstanding when the repeated grant arrives, and its load must return the
// second line's data.
STV_TEST(fabric_resend_after_rest) {
  env.home.config().req_credits = 1;
  env.home.config().latency_min = 40;
  env.home.config().latency_max = 40;
  env.home.config().beat_swap = 0.0;
  bring_up(env);
  set_timeout(env, kTimeout);

  FabricLog log(env);
  CreditGate gate;
  const uint64_t first_line = line_of(kFirst);
  const uint64_t second_line = line_of(kSecond);
  env.per_cycle = [&](uint64_t c) {
    log.sample(c);
    if (!gate.closed && gate.owed == 0 && log.count(REQ_RD_SHARED, first_line) == 1 &&
        log.count(REQ_RD_SHARED, first_line, c) == 1)
      gate.closed = true;
    gate.step(env, c);
  };

  // Original grant held
  bool held = false;
  hold_first(env, REQ_RD_SHARED, held);

  // First miss, then its timeout with no credit for the resend
  OpP first = env.core.load(0, kFirst);
  env.run_until([&] { return log.count(REQ_RD_SHARED, first_line) == 1; }, 200, "the first line's RD_SHARED");
  const SentReq* sent = log.last(REQ_RD_SHARED, first_line);
  if (!sent) return;
  const int id = sent->req.id;
  const uint64_t t = sent->cycle;
  env.run_until([&] { return env.cycle() >= t + kTimeout + 8; }, 2 * kTimeout, "the timeout");
  EXPECT(env, gate.closed, "the REQ credit was never withheld");
  EXPECT(env, log.count(REQ_RD_SHARED, first_line, 0, 1) == 0, "the resend left without a credit");

  // Original grant after the timeout
  const uint64_t released = env.cycle();
  EXPECT(env, env.home.release_answers(id, 1) == 1, "no grant was held for id %d", id);
  env.wait(first, 500);
  const std::vector<SeenAnswer> got = log.answers_of(id, released);
  if (got.empty()) {
    STV_FAIL(env.cycle(), "the original grant of id %d never reached the L1", id);
    return;
  }
  const uint64_t taken = got.front().cycle;

  // Second miss on the same MSHR, credit withheld past one timeout
  OpP second = env.core.load(0, kSecond);
  env.run_until([&] { return env.cycle() >= taken + kTimeout + 20; }, 2 * kTimeout, "one timeout after the grant");
  gate.closed = false;

  env.run_until([&] { return log.count(REQ_RD_SHARED, second_line) > 0; }, 2 * kTimeout,
                "the second line's RD_SHARED");
  env.wait(second, 2000);
  env.home.answer_rule = nullptr;
  env.wait_idle();
  env.per_cycle = nullptr;

  const SentReq* resend = nullptr;
  for (const auto& r : log.reqs)
    if (r.req.resend && r.req.id == id) resend = &r;
  const SentReq* next = log.last(REQ_RD_SHARED, second_line);
  uint64_t repeated = 0;
  if (resend)
    for (const auto& a : log.answers_of(id, resend->cycle + 1))
      if (a.gen == resend->req.gen) {
        repeated = a.cycle;
        break;
      }
  printf("fabric_resend_after_rest: id %d sent %llu, grant %llu, resend %llu, second line on id %d gen %d at %llu, "
         "first answer on that id and gen at %llu\n",
         id, (unsigned long long)t, (unsigned long long)taken, resend ? (unsigned long long)resend->cycle : 0ull,
         next ? next->req.id : -1, next ? next->req.gen : -1, next ? (unsigned long long)next->cycle : 0ull,
         (unsigned long long)repeated);

  EXPECT(env, next != nullptr, "the second line was never requested");
  if (!next) return;
  EXPECT(env, !(resend && next->req.id == id && next->req.gen == resend->req.gen && repeated &&
                next->cycle < repeated && resend->cycle < next->cycle),
         "id %d carried the second line's request in cycle %llu with generation %d, before the repeated grant of "
         "its resend arrived in cycle %llu",
         id, (unsigned long long)next->cycle, next->req.gen, (unsigned long long)repeated);
  EXPECT(env, second->done && second->ld_rsp.status == LD_OK, "the second line's load returned %s",
         status_name(second->ld_rsp.status));
}

// A load miss is answered with its first beat exactly FAB_TIMEOUT, one cycle
// and two cycles after its RD_SHARED left. The first must stop the timer, so
// nothing is resent or counted. The other two must be taken from either
// generation, with one resend no earlier than FAB_TIMEOUT + 3 cycles after
// the request and one FAB_TIMEOUT count each. Every load returns its own
// line's data.
STV_TEST(fabric_read_answer_timeout_edges) {
  env.home.config().latency_min = 20;
  env.home.config().latency_max = 20;
  env.home.config().beat_swap = 0.0;
  bring_up(env);
  set_timeout(env, kTimeout);

  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };
  bool hold = true;
  env.home.answer_rule = [&](int, int op, bool repeat) {
    return op == REQ_RD_SHARED && !repeat && hold ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };

  for (int late = 0; late < 3 && !Log::get().stopped(); ++late) {
    const uint64_t addr = kFirst + 0x1000 * uint64_t(late + 1);
    const uint64_t line = line_of(addr);
    const uint32_t timeouts0 = read(env, reg::cnt_err(reg::kFabTimeoutClass));
    hold = true;
    OpP load = env.core.load(0, addr);
    env.run_until([&] { return log.count(REQ_RD_SHARED, line, 0, 0) == 1; }, 200, "the RD_SHARED");
    const SentReq* sent = log.last(REQ_RD_SHARED, line);
    if (!sent) return;
    const int id = sent->req.id;
    const uint64_t t = sent->cycle;
    const uint64_t target = t + kTimeout + uint64_t(late);

    // Release so that the first beat reaches the port in the target cycle
    env.run_until([&] { return env.cycle() >= target; }, 2 * kTimeout, "the release cycle");
    hold = false;
    EXPECT(env, env.home.release_answers(id, 1) == 1, "round %d: no grant was held for id %d", late, id);
    env.wait(load, 1000);
    env.wait_idle();
    const std::vector<SeenAnswer> got = log.answers_of(id, t + 1);
    if (got.empty()) {
      STV_FAIL(env.cycle(), "round %d: no answer of id %d reached the L1", late, id);
      return;
    }
    const uint64_t arrived = got.front().cycle;
    if (arrived != target) {
      STV_FAIL(env.cycle(), "round %d: set-up put the first beat %llu cycles after the request, %llu intended", late,
               (unsigned long long)(arrived - t), (unsigned long long)(target - t));
      return;
    }

    const SentReq* resend = nullptr;
    for (const auto& r : log.reqs)
      if (r.req.resend && r.req.id == id && r.cycle > t) resend = &r;
    const uint32_t counted = read(env, reg::cnt_err(reg::kFabTimeoutClass)) - timeouts0;
    printf("fabric_read_answer_timeout_edges: answer at t + FAB_TIMEOUT + %d, resend %lld cycles after t, "
           "FAB_TIMEOUT counted %u\n",
           late, resend ? (long long)(resend->cycle - t) : -1ll, counted);
    if (late == 0) {
      EXPECT(env, !resend, "round 0: id %d resent although its answer arrived at t + FAB_TIMEOUT", id);
      EXPECT(env, counted == 0, "round 0: FAB_TIMEOUT counted %u", counted);
    } else {
      EXPECT(env, resend != nullptr, "round %d: id %d not resent with its answer at t + FAB_TIMEOUT + %d", late, id,
             late);
      EXPECT(env, !resend || resend->cycle >= t + kTimeout + 3, "round %d: id %d resent %llu cycles after t", late,
             id, (unsigned long long)(resend ? resend->cycle - t : 0));
      EXPECT(env, counted == 1, "round %d: FAB_TIMEOUT counted %u, 1 expected", late, counted);
    }
    EXPECT(env, load->done && load->ld_rsp.status == LD_OK, "round %d: the load returned %s", late,
           status_name(load->ld_rsp.status));
    env.run(2 * kTimeout);
  }
  env.home.answer_rule = nullptr;
  env.per_cycle = nullptr;
}

// Stray RDAT beats for MSHR id 0 are driven in the last cycle of
// fab_reset_o, in the first cycle after it falls, and in the cycle in which
// the first miss's RD_SHARED on id 0 leaves. Each must be dropped, so the
// miss returns its line's data from the home node's own grant.
STV_TEST(fabric_stray_rdat_reset_edge) {
  bring_up(env);
  env.hold_reset(true);
  env.run(5);
  env.hold_reset(false);

  const uint64_t edge = env.first_cycle_after_reset();
  int strays = 0;
  bool at_request = false;
  auto stray = [&env, &strays] {
    FabRdat rd;
    rd.id = 0;
    rd.gen = 0;
    rd.exclusive = true;
    rd.beat = 0;
    for (int w = 0; w < 4; ++w) rd.data.word[w] = 0xdead0000beef0000ull | uint64_t(w);
    env.in_.rdat_valid = true;
    env.in_.rdat = rd;
    env.dut_.settle(env.in_);
    ++strays;
  };
  env.per_cycle = [&](uint64_t c) {
    if (c == edge || c == edge + 1) stray();
    if (!at_request && env.out_.req_valid && env.out_.req.id == 0 && !env.in_.rdat_valid) {
      at_request = true;
      stray();
    }
  };

  OpP load = env.core.load(0, kFirst);
  env.wait(load, 2000);
  env.wait_idle();
  env.per_cycle = nullptr;
  EXPECT(env, strays == 3 && at_request, "the set-up drove %d stray beats, 3 intended", strays);
  EXPECT(env, load->done && load->ld_rsp.status == LD_OK, "the load after reset returned %s",
         status_name(load->ld_rsp.status));
}

// The L1 holds one REQ credit and spends it on a first miss. The returned
// credit is withheld while a second miss waits, then handed over as one
// pulse. The second RD_SHARED must leave two cycles after the pulse, spent
// from the input flop with the count at zero, and both loads return their
// data.
STV_TEST(fabric_credit_from_flop) {
  env.home.config().req_credits = 1;
  env.home.config().latency_min = 20;
  env.home.config().latency_max = 20;
  bring_up(env);

  FabricLog log(env);
  CreditGate gate;
  gate.closed = true;
  env.per_cycle = [&](uint64_t c) {
    log.sample(c);
    gate.step(env, c);
  };

  // First grant held, so that no COMP_ACK competes for the credit
  bool held = false;
  hold_first(env, REQ_RD_SHARED, held);

  OpP first = env.core.load(0, kFirst);
  env.run_until([&] { return log.count(REQ_RD_SHARED, line_of(kFirst)) == 1; }, 200, "the first RD_SHARED");
  const int first_id = log.last(REQ_RD_SHARED, line_of(kFirst))->req.id;
  OpP second = env.core.load(1, kSecond);
  env.run(60);
  EXPECT(env, gate.owed == 1, "%d credits withheld, 1 expected", gate.owed);
  EXPECT(env, log.count(REQ_RD_SHARED, line_of(kSecond)) == 0, "the second RD_SHARED left without a credit");

  gate.closed = false;
  env.run_until([&] { return log.count(REQ_RD_SHARED, line_of(kSecond)) == 1; }, 200, "the second RD_SHARED");
  const SentReq* sent = log.last(REQ_RD_SHARED, line_of(kSecond));
  if (!sent || !gate.handed) return;
  printf("fabric_credit_from_flop: credit pulse in cycle %llu, RD_SHARED in cycle %llu\n",
         (unsigned long long)gate.handed, (unsigned long long)sent->cycle);
  EXPECT(env, sent->cycle == gate.handed + 2, "the RD_SHARED left %lld cycles after the credit pulse, 2 expected",
         (long long)(sent->cycle - gate.handed));
  env.run_until([&] { return held; }, 200, "the first grant");
  env.home.release_answers(first_id);
  env.home.answer_rule = nullptr;
  env.wait(first, 1000);
  env.wait(second, 1000);
  env.wait_idle();
  env.per_cycle = nullptr;
  EXPECT(env, first->ld_rsp.status == LD_OK && second->ld_rsp.status == LD_OK, "the loads returned %s and %s",
         status_name(first->ld_rsp.status), status_name(second->ld_rsp.status));
}

// Four lines held by the L1 are snooped at once, so the snoops come back to
// back against the four credits held. Four more are snooped when two credits
// have come back, and arrive while returned credits are still on
// fab_snp_credit_o. Every snoop must be
// answered once, the queue must never overflow, and the lines must read back
// their data afterwards.
STV_TEST(fabric_snoop_credit_in_flight) {
  bring_up(env);
  constexpr int kLines = 8;
  uint64_t addr[kLines];
  for (int i = 0; i < kLines; ++i) {
    addr[i] = kFirst + 0x8000 + 0x40 * uint64_t(i);
    env.do_load(0, addr[i]);
  }
  env.wait_idle();

  int snoops = 0;
  int answers = 0;
  int overlaps = 0;
  int run = 0;
  int burst = 0;
  bool second_batch = false;
  int returned = 0;
  env.per_cycle = [&](uint64_t c) {
    // Second batch after two credits have come back, so that the home node
    // sends against a held credit while the next one is on the port
    if (snoops >= kLines / 2) returned += env.out_.snp_credit;
    if (!second_batch && returned == 2) {
      second_batch = true;
      for (int i = kLines / 2; i < kLines; ++i) env.home.send_snoop_to_l1(SNP_SHARED, line_of(addr[i]), c);
    }
    if (env.in_.snp_valid) {
      ++snoops;
      burst = std::max(burst, ++run);
      overlaps += env.out_.snp_credit;
    } else {
      run = 0;
    }
    answers += env.out_.srsp_valid;
  };
  for (int i = 0; i < kLines / 2; ++i) env.home.send_snoop_to_l1(SNP_SHARED, line_of(addr[i]), env.cycle());
  env.run_until([&] { return answers == kLines; }, 2000, "every snoop answer");
  env.wait_idle();
  env.per_cycle = nullptr;
  printf("fabric_snoop_credit_in_flight: %d snoops, %d back to back at most, %d while a credit was on the port\n",
         snoops, burst, overlaps);
  EXPECT(env, snoops == kLines && answers == kLines, "%d snoops sent and %d answered, %d expected", snoops, answers,
         kLines);
  EXPECT(env, burst >= 4, "set-up: at most %d snoops came back to back, 4 intended", burst);
  EXPECT(env, overlaps > 0, "set-up: no snoop arrived while a returned credit was on fab_snp_credit_o");
  for (int i = 0; i < kLines; ++i) {
    OpP load = env.do_load(1, addr[i]);
    EXPECT(env, load->ld_rsp.status == LD_OK, "line %d read back %s", i, status_name(load->ld_rsp.status));
  }
}

// rst_ni falls while a RD_SHARED waits in the REQ output flop, and again
// while the first RDAT beat of a grant waits in its input flop. The request
// must never reach the port, nothing may be taken in reset, and a load
// presented in the first cycle after each reset must miss and return its
// line's data.
STV_TEST(fabric_reset_boundary_flops) {
  env.home.config().req_credits = 1;
  env.home.config().latency_min = 20;
  env.home.config().latency_max = 20;
  env.home.config().beat_swap = 0.0;
  bring_up(env);

  FabricLog log(env);
  CreditGate gate;
  auto watch = [&] {
    env.per_cycle = [&](uint64_t c) {
      log.sample(c);
      gate.step(env, c);
    };
  };
  auto reset_and_reload = [&](uint64_t addr, const char* what) {
    env.hold_reset(true);
    env.run(4);
    env.hold_reset(false);
    OpP again = env.core.load(0, addr);
    env.run(3);
    EXPECT(env, again->accepted && again->first_accept == env.first_cycle_after_reset(),
           "%s: the load was not accepted in the first cycle after reset", what);
    env.wait(again, 2000);
    EXPECT(env, again->done && again->ld_rsp.status == LD_OK, "%s: the load after reset returned %s", what,
           status_name(again->ld_rsp.status));
    env.wait_idle();
  };

  // RD_SHARED in the output flop: the withheld credit is handed over, the
  // request is granted one cycle later and sits in the flop the cycle after.
  // The first grant is held, so that no COMP_ACK takes the credit.
  watch();
  gate.closed = true;
  bool held_first = false;
  hold_first(env, REQ_RD_SHARED, held_first);
  const uint64_t line_a = line_of(kFirst);
  env.core.load(0, kFirst);
  env.run_until([&] { return log.count(REQ_RD_SHARED, line_a) == 1; }, 200, "the first RD_SHARED");
  OpP blocked = env.core.load(1, kSecond);
  env.run(40);
  env.home.answer_rule = nullptr;
  const size_t before = log.reqs.size();
  gate.closed = false;
  env.run_until([&] { return gate.handed != 0; }, 100, "the credit pulse");
  env.run_until([&] { return env.cycle() == gate.handed + 2; }, 10, "the output flop cycle");
  EXPECT(env, log.reqs.size() == before, "a request left before the reset cycle");
  env.per_cycle = nullptr;
  reset_and_reload(kSecond, "REQ in its output flop");
  EXPECT(env, !blocked->done || blocked->ld_rsp.status == LD_OK, "the load cut by reset returned %s",
         status_name(blocked->ld_rsp.status));
  EXPECT(env, log.count(REQ_RD_SHARED, line_of(kSecond)) == 1,
         "%d RD_SHARED of the second line reached the port, only the one after reset expected",
         log.count(REQ_RD_SHARED, line_of(kSecond)));

  // First RDAT beat in the input flop
  gate = CreditGate();
  watch();
  bool hold = true;
  env.home.answer_rule = [&](int, int op, bool repeat) {
    return op == REQ_RD_SHARED && !repeat && hold ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };
  const uint64_t third = kFirst + 0x2000;
  env.core.load(0, third);
  env.run_until([&] { return log.count(REQ_RD_SHARED, line_of(third)) == 1; }, 200, "the third RD_SHARED");
  const int id = log.last(REQ_RD_SHARED, line_of(third))->req.id;
  env.run_until([&] { return env.home.held_answers(id) == 1; }, 200, "the held grant");
  hold = false;
  const uint64_t beat = env.cycle();
  env.home.release_answers(id, 1);
  env.run_until([&] { return env.cycle() == beat + 1; }, 10, "the beat");
  EXPECT(env, !log.answers.empty() && log.answers.back().cycle == beat, "set-up: the first beat did not arrive in "
                                                                          "cycle %llu",
         (unsigned long long)beat);
  env.home.answer_rule = nullptr;
  env.per_cycle = nullptr;
  reset_and_reload(third, "RDAT beat in its input flop");
}

// Thread 0 ends an escalated transaction with one REQ credit in the L1. The
// credit returned for its TOKEN_REL is withheld and the COMP is held past
// FAB_TIMEOUT, so the resend waits. The COMP is then delivered, agent B takes
// the token, and thread 1 asks to escalate. The credit is withheld until the
// id has rested, then the resend leaves and thread 1's TOKEN_ACQ follows on
// the same id and generation. The home node's repeated COMP for the resend
// must not be taken as a token grant while agent B holds the token.
STV_TEST(fabric_token_release_late_resend) {
  env.home.config().req_credits = 1;
  bring_up(env);
  set_timeout(env, kTimeout);
  watch_token(env);
  FabricLog log(env);
  CreditGate gate;
  bool gate_armed = false;
  uint64_t armed_from = 0;
  env.per_cycle = [&](uint64_t c) {
    log.sample(c);
    if (gate_armed && !gate.closed && gate.owed == 0 && log.count(REQ_TOKEN_REL, ~uint64_t(0), armed_from) == 1)
      gate.closed = true;
    gate.step(env, c);
  };

  const uint64_t a = kFirst + 0x20000;
  const uint64_t b = kFirst + 0x21000;
  saturate_aborts(env, 1, b);
  saturate_aborts(env, 0, a);
  env.do_tx(0, OP_TXBEGIN, true);
  EXPECT(env, env.ref.thread(0).escalated && env.home.token_holder() == kL1,
         "the fifth constrained TXBEGIN of thread 0 did not escalate");
  env.do_load(0, a);
  env.do_store(0, a + 8, 0x5e5);
  env.wait_idle();

  // TOKEN_REL with its COMP held and no credit for the resend
  env.home.answer_rule = [](int id, int op, bool repeat) {
    return id == kFabIdToken && op == REQ_TOKEN_REL && !repeat ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };
  armed_from = env.cycle();
  gate_armed = true;
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "thread 0's escalated transaction answered %d", end->tx_rsp.status);
  env.run_until([&] { return log.count(REQ_TOKEN_REL, ~uint64_t(0), armed_from) == 1; }, 400, "the TOKEN_REL");
  const SentReq* rel = log.last(REQ_TOKEN_REL);
  if (!rel) return;
  const uint64_t t = rel->cycle;
  env.run_until([&] { return env.cycle() >= t + kTimeout + 8; }, 2 * kTimeout, "the timeout");
  EXPECT(env, gate.closed, "the REQ credit was never withheld");

  // COMP delivered, agent B takes the token, thread 1 asks
  env.home.release_answers(kFabIdToken);
  env.home.answer_rule = nullptr;
  env.run(20);
  env.home.agent_request(kPhantomB, REQ_TOKEN_ACQ, 0, env.cycle());
  env.run_until([&] { return env.home.token_holder() == kPhantomB; }, 400, "agent B to get the token");
  OpP begin1 = env.core.txop(1, OP_TXBEGIN, true);
  const std::vector<SeenAnswer> got = log.answers_of(kFabIdToken, t + 1);
  const uint64_t taken = got.empty() ? env.cycle() : got.front().cycle;
  env.run_until([&] { return env.cycle() >= taken + kTimeout + 20; }, 2 * kTimeout, "one timeout after the COMP");

  // Credit back: the resend, then thread 1's TOKEN_ACQ
  gate.closed = false;
  gate_armed = false;
  env.run_until([&] { return log.count(REQ_TOKEN_ACQ, ~uint64_t(0), taken) == 1; }, 400, "thread 1's TOKEN_ACQ");
  env.run(200);
  printf("fabric_token_release_late_resend: TOKEN_REL %llu, COMP %llu, resend %d, TOKEN_ACQ %d, escalated %d, "
         "holder %d\n",
         (unsigned long long)t, (unsigned long long)taken, log.count(REQ_TOKEN_REL, ~uint64_t(0), t, 1),
         log.count(REQ_TOKEN_ACQ, ~uint64_t(0), taken), int(env.ref.thread(1).escalated), env.home.token_holder());
  EXPECT(env, !(begin1->done && env.ref.thread(1).escalated && env.home.token_holder() != kL1),
         "thread 1 runs escalated while the home node records agent %d as token holder", env.home.token_holder());

  // Agent B releases, and thread 1 ends
  env.home.agent_request(kPhantomB, REQ_TOKEN_REL, 0, env.cycle());
  env.wait(begin1, 4000);
  env.do_tx(1, OP_TXEND);
  clear_rules(env);
  env.wait_idle();
  env.per_cycle = nullptr;
  env.home.l1_escalated = nullptr;
}
