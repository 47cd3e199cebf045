// =============================================================================
// soak_mixed.cpp : every traffic kind at eight agents
// =============================================================================
#include <algorithm>
#include <set>

#include "inject.h"
#include "model_steps.h"
#include "traffic.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr int kAgents = 8;
constexpr double kConflict = 0.3;
constexpr uint64_t kCycles = 200000;
constexpr uint64_t kInjectEvery = 1000;
constexpr uint64_t kEscalationEvery = 25000;
constexpr uint64_t kEscalationLine = 0x90300040ull;
constexpr double kSnoopRate = 1.0 / 300;

uint64_t accesses(const Env& env) { return env.core.loads_ok + env.core.stores_accepted; }

// Four aborted constrained attempts, then an escalated one that is snooped
// until its RETRY window closes. Its count stays at 4, so the next
// constrained transaction of the traffic on that thread escalates as well.
void escalate(Env& env, int thread) {
  saturate_aborts(env, thread, kEscalationLine);
  env.do_tx(thread, OP_TXBEGIN, true);
  env.do_load(thread, kEscalationLine);
  env.home.send_snoop_to_l1(SNP_INV, line_of(kEscalationLine), env.cycle());
  env.run_until([&] { return env.ref.thread(thread).doomed; }, uint64_t(kRetryWindow) + 4000,
                "the RETRY window of an escalated transaction to close");
  env.do_tx(thread, OP_TXEND);
}

}  // namespace

// =============================================================================
// Mixed soak
// =============================================================================
// Both threads run the random programs of the random tests (transactions,
// nesting, suspended accesses and plain stores) against seven agents, over
// lines that crowd two sets. The fabric stalls its credits, answers late
// enough to force a resend now and then, answers some L1 reads RSP_RETRY,
// loses TOKEN_REL answers and delays token answers. Directed snoops reach
// random lines of the traffic, and every line an aborted L1 transaction wrote
// is snooped so that its data is checked against the serial image. Every
// 1,000 accesses the core pauses and one single-bit or double-bit data error
// goes into a line of the injection region, and one thread is escalated
// every 25,000 cycles. --cycles sets the length of the traffic.
STV_TEST(soak_mixed) {
  bring_up(env);
  HomeConfig& hc = env.home.config();
  hc.credit_stall = 0.005;
  hc.stall_max = 150;
  hc.latency_min = 10;
  hc.latency_max = 160;
  hc.req_credits = 2;
  hc.wdat_credits = 2;
  hc.srsp_credits = 2;
  hc.token_rel_loss = 0.1;
  hc.token_late = 0.1;
  hc.fab_timeout = reg::kFabTimeoutReset;
  // Late by more than one timeout and less than the bound of rule 12, so the
  // resend takes the repeated answer and the late one is dropped
  hc.late_answer = 0.001;
  hc.late_cycles = hc.fab_timeout + hc.fab_timeout / 4;
  hc.retry_l1 = 0.01;
  Injector injector(env);
  if (!injector.probe()) return;

  TrafficConfig tc;
  tc.conflict = kConflict;
  tc.crowd_p = 0.25;
  tc.constrained_p = 0.4;
  tc.tx_max = 10;
  Traffic traffic(env, tc, env.opt.seed * 1000003 + 11);
  env.add_agents(kAgents - 1, traffic.agent_config(kConflict));
  watch_token(env);
  Rng rng(env.opt.seed * 2750159 + 7);

  // Lines of the traffic that directed snoops pick from
  std::vector<uint64_t> snoop_lines;
  for (uint64_t line : traffic.agent_config(kConflict).shared_lines) snoop_lines.push_back(line);

  // Pre-transaction image probes
  std::set<uint64_t> probe_lines;
  uint64_t probes = 0;
  env.core.on_abort = [&](uint64_t c, const AbortNote& note) {
    for (const auto& w : env.ref.thread(note.thread).spec) probe_lines.insert(line_of(w.first));
    env.ref.abort_note(c, note);
  };

  // RETRY window, by the cycle each snoop was accepted
  uint64_t snoop_sent[64] = {0};
  uint64_t window_first = 0;
  uint64_t window_longest = 0;
  uint64_t retries = 0;
  uint64_t directed = 0;
  bool holding = false;
  bool pausing = false;
  env.per_cycle = [&](uint64_t c) {
    traffic.step(c);
    if (!probe_lines.empty()) {
      for (uint64_t line : probe_lines) {
        env.home.send_snoop_to_l1(SNP_SHARED, line, c);
        ++probes;
      }
      probe_lines.clear();
    }
    if (!pausing && rng.chance(kSnoopRate)) {
      const uint64_t line = snoop_lines[rng.below(snoop_lines.size())];
      env.home.send_snoop_to_l1(rng.chance(0.5) ? SNP_INV : SNP_SHARED, line, c);
      ++directed;
    }
    if (env.in_.snp_valid) snoop_sent[env.in_.snp.id & 63] = c;
    const bool held = env.home.token_holder() == kL1;
    if (held && !holding) window_first = 0;
    holding = held;
    if (env.out_.srsp_valid && env.out_.srsp.op == SRSP_RETRY) {
      const uint64_t sent = snoop_sent[env.out_.srsp.id & 63];
      if (!window_first) window_first = sent;
      window_longest = std::max(window_longest, sent - window_first);
      ++retries;
    }
  };

  // Traffic with pauses for injections and escalations
  const uint64_t cycles = env.opt.cycles_given ? env.opt.cycles : kCycles;
  const uint64_t start = env.cycle();
  const uint64_t end = start + cycles;
  env.watchdog = end + 400000;
  uint64_t next_injection = kInjectEvery;
  uint64_t next_escalation = start + kEscalationEvery;
  int episodes = 0;
  int doubles = 0;
  for (int i = 0; i < kInjectLines; ++i) env.core.store(0, kInjectRegion + uint64_t(i) * kLineBytes, 0);
  while (env.cycle() < end && !Log::get().stopped()) {
    env.tick();
    const bool inject_now = accesses(env) >= next_injection;
    const bool escalate_now = env.cycle() >= next_escalation;
    if (!inject_now && !escalate_now) continue;
    traffic.stop();
    pausing = true;
    env.run_until([&] { return traffic.drained() && env.home.l1_quiet(); }, 200000, "the core to pause");
    if (inject_now) {
      next_injection += kInjectEvery;
      const int bits = rng.chance(0.1) ? 2 : 1;
      const uint64_t a = kInjectRegion + kLineBytes * rng.below(kInjectLines) + 8 * rng.below(8);
      env.do_store(0, a, (uint64_t(0xE0) << 56) | (env.cycle() << 8));
      injector.data_error(a, (uint64_t(0xE1) << 56) | (env.cycle() << 8), bits);
      // The poisoned word is written over, so that no later load meets it
      if (bits == 2) {
        env.do_store(0, a, (uint64_t(0xE2) << 56) | (env.cycle() << 8));
        ++doubles;
      }
    }
    if (escalate_now) {
      next_escalation += kEscalationEvery;
      escalate(env, episodes++ & 1);
    }
    pausing = false;
    traffic.resume();
  }

  // Drain
  traffic.stop();
  pausing = true;
  env.stop_agents();
  env.run_until([&] { return traffic.drained() && env.agents_quiet(); }, 200000, "the traffic to drain");
  env.run_until([&] { return env.home.idle(); }, 200000, "the fabric to go idle");
  env.per_cycle = nullptr;
  env.core.on_abort = [&env](uint64_t c, const AbortNote& n) { env.ref.abort_note(c, n); };
  env.home.l1_escalated = nullptr;

  // Figures
  const RefStats& rs = env.ref.stats();
  const HomeStats& hs = env.home.stats();
  injector.print();
  printf("soak_mixed: %llu cycles, %llu accesses, %llu units (%llu transactions), L1 commits %llu/%llu, aborts "
         "%llu/%llu, serial commits %llu, loads checked %llu\n",
         (unsigned long long)(env.cycle() - start), (unsigned long long)accesses(env),
         (unsigned long long)traffic.units, (unsigned long long)traffic.txs, (unsigned long long)rs.commits[0],
         (unsigned long long)rs.commits[1], (unsigned long long)rs.aborts[0], (unsigned long long)rs.aborts[1],
         (unsigned long long)env.serial.commits(), (unsigned long long)rs.loads_checked);
  printf("soak_mixed: aborts by cause");
  for (int c = 1; c < 10; ++c) printf(" %s %llu", cause_name(c), (unsigned long long)rs.causes[c]);
  printf("\n");
  printf("soak_mixed: requests");
  for (int op = 0; op < 9; ++op) printf(" %s %llu", req_name(op), (unsigned long long)hs.l1_reqs[op]);
  printf("\n");
  printf("soak_mixed: %llu snoops to the L1 (%llu directed, %llu abort probes), SRSP ACK %llu ACK_DATA %llu RETRY "
         "%llu, %llu resends, %llu RSP_RETRY to requesters\n",
         (unsigned long long)hs.snoops_to_l1, (unsigned long long)directed, (unsigned long long)probes,
         (unsigned long long)hs.srsp[SRSP_ACK], (unsigned long long)hs.srsp[SRSP_ACK_DATA],
         (unsigned long long)hs.srsp[SRSP_RETRY], (unsigned long long)hs.resends,
         (unsigned long long)hs.retries_to_requesters);
  printf("soak_mixed: %d escalation episodes, %llu tokens granted, %llu L1 TOKEN_ACQ, longest RETRY window %llu "
         "cycles, %llu token answers lost, %llu late, %zu injections (%d double-bit)\n",
         episodes, (unsigned long long)hs.tokens_granted, (unsigned long long)hs.l1_reqs[REQ_TOKEN_ACQ],
         (unsigned long long)window_longest, (unsigned long long)hs.token_answers_lost,
         (unsigned long long)hs.token_answers_late, injector.list().size(), doubles);

  EXPECT(env, env.serial.commits() > 0 && rs.commits[0] > 0 && rs.commits[1] > 0,
         "both threads must commit, serial commits %llu", (unsigned long long)env.serial.commits());
  EXPECT(env, rs.aborts[0] + rs.aborts[1] > 0 && probes > 0, "no L1 abort was probed, so the image check never ran");
  EXPECT(env, !injector.list().empty(), "no error was injected");
  EXPECT(env, injector.single_missed() == 0, "%d single-bit errors were not corrected as specified",
         injector.single_missed());
  int missed = 0;
  for (const auto& i : injector.list()) missed += !i.ok;
  EXPECT(env, missed == 0, "%d injected errors were not handled as specified", missed);
  EXPECT(env, hs.l1_reqs[REQ_TOKEN_ACQ] > 0 && retries > 0,
         "the L1 sent %llu TOKEN_ACQ and %llu RETRY answers, so the token and RETRY window checks never ran",
         (unsigned long long)hs.l1_reqs[REQ_TOKEN_ACQ], (unsigned long long)retries);
  EXPECT(env, window_longest <= uint64_t(kRetryWindow) + 6,
         "snoops answered RETRY in one escalation were sent %llu cycles apart, the window is %d",
         (unsigned long long)window_longest, kRetryWindow);
}
