// =============================================================================
// random_agents8_inject.cpp : the command-line random run, bounded for make test
// =============================================================================
#include <algorithm>
#include <map>
#include <set>

#include "inject.h"
#include "model_steps.h"
#include "traffic.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr int kAgents = 8;
constexpr double kConflict = 0.2;
constexpr double kInject = 1e-3;
constexpr uint64_t kCycles = 250000;

constexpr uint64_t kEscalationEvery = 20000;
constexpr uint64_t kEscalationLine = 0x90300000ull;

uint64_t accesses(const Env& env) { return env.core.loads_ok + env.core.stores_accepted; }

// The traffic alone never gets a thread to four constrained aborts in a row,
// so the run escalates one thread now and then. Snoops of a line that no
// agent uses abort it four times, and its escalated transaction is snooped
// until the RETRY window closes. It ends aborted, so the thread's count stays
// at 4 and its next constrained transaction from the traffic escalates too.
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

// The run of ./vstv --seed 11 --agents 8 --conflict 0.2 --inject 1e-3, cut to
// a fixed number of cycles, with an escalation every 20,000 cycles. TOKEN_REL
// answers are lost and token answers are late at a small rate. After every abort of an L1 transaction the lines it
// wrote are snooped, so that the data the L1 returns for them is checked
// against the serial image. The run also checks that one agent at most holds
// the token and that RETRY answers stay inside the window.
STV_TEST(random_agents8_inject) {
  bring_up(env);
  HomeConfig& hc = env.home.config();
  hc.token_rel_loss = 0.1;
  hc.token_late = 0.1;
  hc.fab_timeout = reg::kFabTimeoutReset;
  Injector injector(env);
  if (!injector.probe()) return;
  TrafficConfig tc;
  tc.conflict = kConflict;
  Traffic traffic(env, tc, env.opt.seed * 1000003);
  env.add_agents(kAgents - 1, traffic.agent_config(kConflict));
  watch_token(env);

  // Pre-transaction image probes
  std::set<uint64_t> probe_lines;
  uint64_t probes = 0;
  uint64_t probe_data = 0;
  env.core.on_abort = [&](uint64_t c, const AbortNote& note) {
    for (const auto& w : env.ref.thread(note.thread).spec) probe_lines.insert(line_of(w.first));
    env.ref.abort_note(c, note);
  };

  // RETRY window, by the cycle each snoop was accepted
  uint64_t snoop_sent[64] = {0};
  uint64_t window_first = 0;
  uint64_t window_longest = 0;
  uint64_t retries = 0;
  bool holding = false;
  env.per_cycle = [&](uint64_t c) {
    traffic.step(c);
    if (!probe_lines.empty()) {
      for (uint64_t line : probe_lines) {
        env.home.send_snoop_to_l1(SNP_SHARED, line, c);
        ++probes;
      }
      probe_lines.clear();
    }
    if (env.in_.snp_valid) snoop_sent[env.in_.snp.id & 63] = c;
    if (env.out_.wdat_valid && env.out_.wdat.snoop && env.out_.wdat.beat == 0) ++probe_data;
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

  // Traffic with one injected error every 1,000 accesses
  const uint64_t every = uint64_t(1.0 / kInject);
  const uint64_t cycles = env.opt.cycles_given ? env.opt.cycles : kCycles;
  const uint64_t start = env.cycle();
  const uint64_t end = start + cycles;
  uint64_t next = every;
  uint64_t next_escalation = start + kEscalationEvery;
  int episodes = 0;
  for (int i = 0; i < kInjectLines; ++i) env.core.store(0, kInjectRegion + uint64_t(i) * kLineBytes, 0);
  while (env.cycle() < end && !Log::get().stopped()) {
    env.tick();
    const bool inject_now = accesses(env) >= next;
    const bool escalate_now = env.cycle() >= next_escalation;
    if (!inject_now && !escalate_now) continue;
    traffic.stop();
    env.run_until([&] { return traffic.drained() && env.home.l1_quiet(); }, 100000, "the core to pause");
    if (inject_now) {
      next += every;
      uint64_t a = kInjectRegion + kLineBytes * env.rng.below(kInjectLines) + 8 * env.rng.below(8);
      env.do_store(0, a, (uint64_t(0xE0) << 56) | (env.cycle() << 8));
      injector.data_error(a, (uint64_t(0xE1) << 56) | (env.cycle() << 8), 1);
    }
    if (escalate_now) {
      next_escalation += kEscalationEvery;
      escalate(env, episodes++ & 1);
    }
    traffic.resume();
  }

  // Drain
  traffic.stop();
  env.stop_agents();
  env.run_until([&] { return traffic.drained() && env.agents_quiet(); }, 100000, "random traffic to drain");
  env.run_until([&] { return env.home.idle(); }, 100000, "the fabric to go idle");
  env.per_cycle = nullptr;
  env.core.on_abort = [&env](uint64_t c, const AbortNote& n) { env.ref.abort_note(c, n); };
  env.home.l1_escalated = nullptr;

  // Figures
  const RefStats& rs = env.ref.stats();
  const HomeStats& hs = env.home.stats();
  injector.print();
  printf("random_agents8_inject: %llu cycles, %llu accesses, L1 commits %llu/%llu, aborts %llu/%llu, serial commits "
         "%llu\n",
         (unsigned long long)(env.cycle() - start), (unsigned long long)accesses(env),
         (unsigned long long)rs.commits[0], (unsigned long long)rs.commits[1], (unsigned long long)rs.aborts[0],
         (unsigned long long)rs.aborts[1], (unsigned long long)env.serial.commits());
  printf("random_agents8_inject: aborts by cause");
  for (int c = 1; c < 10; ++c) printf(" %s %llu", cause_name(c), (unsigned long long)rs.causes[c]);
  printf("\n");
  printf("random_agents8_inject: %llu RETRY answers, longest RETRY window %llu cycles, %llu tokens granted, "
         "%llu L1 TOKEN_ACQ, %llu token answers lost, %llu late, %llu TOKEN_REL resent\n",
         (unsigned long long)retries, (unsigned long long)window_longest, (unsigned long long)hs.tokens_granted,
         (unsigned long long)hs.l1_reqs[REQ_TOKEN_ACQ], (unsigned long long)hs.token_answers_lost,
         (unsigned long long)hs.token_answers_late, (unsigned long long)hs.token_resends);
  printf("random_agents8_inject: %d escalation episodes, %llu abort probes, %llu snoop data transfers\n", episodes,
         (unsigned long long)probes, (unsigned long long)probe_data);

  EXPECT(env, env.serial.commits() > 0, "no transaction committed");
  EXPECT(env, rs.aborts[0] + rs.aborts[1] > 0 && probes > 0, "no L1 abort was probed, so the image check never ran");
  EXPECT(env, !injector.list().empty(), "no error was injected");
  EXPECT(env, injector.single_missed() == 0, "%d single-bit errors were not corrected as specified",
         injector.single_missed());
  EXPECT(env, hs.l1_reqs[REQ_TOKEN_ACQ] > 0 && retries > 0,
         "the L1 sent %llu TOKEN_ACQ and %llu RETRY answers, so the token answer and RETRY window checks never ran",
         (unsigned long long)hs.l1_reqs[REQ_TOKEN_ACQ], (unsigned long long)retries);
  EXPECT(env, window_longest <= uint64_t(kRetryWindow) + 6,
         "snoops answered RETRY in one escalation were sent %llu cycles apart, the window is %d",
         (unsigned long long)window_longest, kRetryWindow);
}
