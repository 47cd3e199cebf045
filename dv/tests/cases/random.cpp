// =============================================================================
// random.cpp : random runs, reset under traffic and the target measurements
// =============================================================================
#include <algorithm>

#include "env.h"
#include "inject.h"
#include "traffic.h"

using namespace stv;

namespace {

void bring_up(Env& env) {
  env.reset(8);
  env.run(40);
}

uint64_t accesses(const Env& env) { return env.core.loads_ok + env.core.stores_accepted; }

// Random traffic from both threads and `others` agents, then a drain in
// which every open transaction closes and the fabric goes quiet.
void random_run(Env& env, int others, double conflict, uint64_t cycles, const HomeConfig* hc = nullptr,
                double inject = 0.0, uint64_t salt = 0, const TrafficConfig* given = nullptr) {
  if (hc) env.home.config() = *hc;
  bring_up(env);
  Injector injector(env);
  if (inject > 0 && !injector.probe()) return;
  TrafficConfig tc = given ? *given : TrafficConfig();
  tc.conflict = conflict;
  Traffic traffic(env, tc, env.opt.seed * 1000003 + salt);
  env.add_agents(others, traffic.agent_config(conflict));
  env.per_cycle = [&](uint64_t c) { traffic.step(c); };
  if (inject <= 0) {
    env.run(cycles);
  } else {
    // Every 1/inject accesses the core pauses until the L1 has nothing in
    // flight, one error goes into a store to a line that only the injections
    // use, and the word is read back. The agents keep running, because they
    // never touch those lines. Without --cycles the run lasts the
    // specification's 200,000 accesses.
    const uint64_t every = uint64_t(1.0 / inject);
    const uint64_t target = env.opt.cycles_given ? ~uint64_t(0) : 200000;
    const uint64_t end = env.cycle() + (env.opt.cycles_given ? cycles : 40 * target);
    const uint64_t start = env.cycle();
    uint64_t next = every;
    uint64_t paused = 0;
    for (int i = 0; i < kInjectLines; ++i) env.core.store(0, kInjectRegion + uint64_t(i) * kLineBytes, 0);
    while (env.cycle() < end && accesses(env) < target && !Log::get().stopped()) {
      env.tick();
      if (accesses(env) < next) continue;
      next += every;
      uint64_t pause = env.cycle();
      traffic.stop();
      env.run_until([&] { return traffic.drained() && env.home.l1_quiet(); }, 100000,
                    "the core to pause for an injection");
      uint64_t a = kInjectRegion + kLineBytes * env.rng.below(kInjectLines) + 8 * env.rng.below(8);
      env.do_store(0, a, (uint64_t(0xE0) << 56) | (env.cycle() << 8));
      injector.data_error(a, (uint64_t(0xE1) << 56) | (env.cycle() << 8), 1);
      traffic.resume();
      paused += env.cycle() - pause;
    }
    EXPECT(env, accesses(env) >= target || env.opt.cycles_given, "random: %llu accesses in %llu cycles",
           (unsigned long long)accesses(env), (unsigned long long)(env.cycle() - start));
    injector.print();
    printf("random: %llu accesses, %zu injections, %llu of %llu cycles paused for them\n",
           (unsigned long long)accesses(env), injector.list().size(), (unsigned long long)paused,
           (unsigned long long)(env.cycle() - start));
    EXPECT(env, injector.single_missed() == 0, "%d single-bit errors were not corrected as specified",
           injector.single_missed());
    cycles = env.cycle() - start;
  }
  traffic.stop();
  env.stop_agents();
  env.run_until([&] { return traffic.drained() && env.agents_quiet(); }, 100000, "random traffic to drain");
  env.run_until([&] { return env.home.idle(); }, 100000, "the fabric to go idle");
  env.per_cycle = nullptr;
  EXPECT(env, env.serial.commits() > 0 || cycles < 1000, "no transaction committed in %llu cycles",
         (unsigned long long)cycles);
  fprintf(stderr, "random: %llu cycles, %llu accesses, %llu units (%llu transactions), L1 commits %llu/%llu aborts %llu/%llu, "
                  "serial commits %llu, reads checked %llu, snoops %llu\n",
          (unsigned long long)cycles, (unsigned long long)accesses(env),
          (unsigned long long)traffic.units, (unsigned long long)traffic.txs,
          (unsigned long long)env.ref.stats().commits[0],
          (unsigned long long)env.ref.stats().commits[1], (unsigned long long)env.ref.stats().aborts[0],
          (unsigned long long)env.ref.stats().aborts[1], (unsigned long long)env.serial.commits(),
          (unsigned long long)env.serial.checked_reads(), (unsigned long long)env.home.stats().snoops_to_l1);
  const HomeStats& hs = env.home.stats();
  fprintf(stderr, "random: requests");
  for (int op = 0; op < 9; ++op) fprintf(stderr, " %s %llu", req_name(op), (unsigned long long)hs.l1_reqs[op]);
  fprintf(stderr, ", SRSP RETRY %llu\nrandom: aborts", (unsigned long long)hs.srsp[SRSP_RETRY]);
  for (int c = 1; c < 10; ++c) fprintf(stderr, " %s %llu", cause_name(c), (unsigned long long)env.ref.stats().causes[c]);
  fprintf(stderr, "\n");
}

uint64_t cycles_or(const Env& env, uint64_t dflt) { return env.opt.cycles_given ? env.opt.cycles : dflt; }

}  // namespace

// =============================================================================
// Random runs
// =============================================================================
// The command-line run: ./vstv --seed 11 --agents 8 --conflict 0.2 --inject 1e-3
STV_TEST(random) {
  random_run(env, env.opt.agents - 1, env.opt.conflict, cycles_or(env, 100000), nullptr, env.opt.inject);
}

STV_TEST(random_alone) { random_run(env, 0, 0.2, cycles_or(env, 150000)); }
STV_TEST(random_agents4) { random_run(env, 3, 0.2, cycles_or(env, 200000)); }
STV_TEST(random_agents4_b) { random_run(env, 3, 0.4, cycles_or(env, 200000), nullptr, 0.0, 1); }
STV_TEST(random_agents8) { random_run(env, 7, 0.2, cycles_or(env, 200000), nullptr, 0.0, 2); }
STV_TEST(random_agents8_hot) { random_run(env, 7, 0.5, cycles_or(env, 200000)); }

// Long transactions over lines that crowd two sets: evictions of read and
// written lines, the signature, the victim buffer and escalation
STV_TEST(random_crowd) {
  TrafficConfig tc;
  tc.crowd_p = 0.6;
  tc.tx_min = 4;
  tc.tx_max = 14;
  tc.constrained_p = 0.7;
  tc.store_p = 0.45;
  random_run(env, 3, 0.3, cycles_or(env, 200000), nullptr, 0.0, 3, &tc);
}

STV_TEST(random_backpressure) {
  HomeConfig hc;
  hc.credit_stall = 0.02;
  hc.stall_max = 300;
  hc.latency_min = 20;
  hc.latency_max = 200;
  hc.req_credits = 2;
  hc.wdat_credits = 2;
  hc.srsp_credits = 1;
  random_run(env, 3, 0.3, cycles_or(env, 150000), &hc);
}

// =============================================================================
// Reset under traffic
// =============================================================================
STV_TEST(reset_mid_traffic) {
  bring_up(env);
  TrafficConfig tc;
  Traffic traffic(env, tc, env.opt.seed);
  env.add_agents(3, traffic.agent_config(0.3));
  env.per_cycle = [&](uint64_t c) { traffic.step(c); };
  for (int round = 0; round < 4 && !Log::get().stopped(); ++round) {
    env.run(3000 + env.rng.below(2000));
    // Reset while loads, stores, misses, writebacks and snoops are in flight
    env.hold_reset(true);
    env.run(1 + env.rng.below(10));
    env.hold_reset(false);
    // A load in the first cycle after reset ends must be accepted
    OpP first = env.core.load(0, kTxRegion + 0x40 * env.rng.below(64));
    env.run(3);
    EXPECT(env, first->accepted || first->done, "a load in the first cycle after reset was not accepted");
    EXPECT(env, first->first_accept == env.first_cycle_after_reset(),
           "the first load after reset was accepted in cycle %llu, the first cycle after reset is %llu",
           (unsigned long long)first->first_accept, (unsigned long long)env.first_cycle_after_reset());
    env.wait(first, 20000);
  }
  traffic.stop();
  env.stop_agents();
  if (!env.run_until([&] { return traffic.drained() && env.agents_quiet(); }, 100000, "traffic to drain"))
    fprintf(stderr, "%s", env.home.describe_busy().c_str());
  env.run_until([&] { return env.home.idle(); }, 100000, "the fabric to go idle");
  env.per_cycle = nullptr;
}

// A load, a store and a register access in the first cycle after reset, then
// a load and a TX operation in the first cycle after a second reset
STV_TEST(reset_first_cycle_access) {
  bring_up(env);
  env.do_store(0, kTxRegion, 0x1234);
  for (int round = 0; round < 2 && !Log::get().stopped(); ++round) {
    env.hold_reset(true);
    env.run(5);
    env.hold_reset(false);
    OpP ld = env.core.load(0, kTxRegion + 0x40 + 0x40 * uint64_t(round));
    OpP other = round == 0 ? env.core.store(0, kTxRegion + 8, 0x5678) : env.core.txop(1, OP_TXSTAT);
    env.run(1);
    env.in_.psel = true;
    env.in_.pwrite = false;
    env.in_.paddr = 0;
    env.run(1);
    env.in_.penable = true;
    uint64_t first = env.cycle();
    EXPECT(env, first == env.first_cycle_after_reset(), "harness: cycle %llu is not the first after reset",
           (unsigned long long)first);
    env.tick();
    EXPECT(env, env.out_.pready && env.out_.prdata == 0x53540100u && !env.out_.pslverr,
           "register read in the first cycle after reset: PREADY %d PRDATA 0x%08x", env.out_.pready,
           env.out_.prdata);
    env.in_.psel = env.in_.penable = false;
    EXPECT(env, ld->accepted && ld->first_accept == first, "load not accepted in the first cycle after reset");
    EXPECT(env, other->accepted && other->first_accept == first, "%s not accepted in the first cycle after reset",
           op_name(other->st.op));
    env.wait(ld);
    if (round == 1) {
      env.wait(other);
      EXPECT(env, other->tx_rsp.cause == CAUSE_NONE && other->tx_rsp.depth == 0, "TXSTAT after reset: cause %s depth %d",
             cause_name(other->tx_rsp.cause), other->tx_rsp.depth);
    }
    env.do_load(1, kTxRegion + 8);
    env.wait_idle();
  }
}

// Reset during a transaction: the thread is idle afterwards and its
// speculative stores are gone
STV_TEST(reset_in_transaction) {
  bring_up(env);
  env.do_store(0, kTxRegion + 0x200, 0x1);
  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, kTxRegion + 0x200, 0xbad0bad0ull);
  env.do_load(0, kTxRegion + 0x240);
  env.hold_reset(true);
  env.run(4);
  env.hold_reset(false);
  env.run(2);
  OpP s = env.do_tx(0, OP_TXSTAT);
  EXPECT(env, s->tx_rsp.depth == 0 && s->tx_rsp.cause == CAUSE_NONE && s->tx_rsp.status == TX_OK,
         "TXSTAT after reset in a transaction: depth %d cause %s status %d", s->tx_rsp.depth,
         cause_name(s->tx_rsp.cause), s->tx_rsp.status);
  env.do_load(1, kTxRegion + 0x200);
  env.wait_idle();
}

// =============================================================================
// Hit throughput
// =============================================================================
// Both threads run one transaction that spans the window, so no TX operation
// takes the store port while it is measured. Every cycle the core offers a
// load on each load port and a store on the store port, made for whichever
// thread may take the slot. Each thread's 32-line working set slides by one
// line every 250 cycles over lines made dirty beforehand, so the first store
// to each new line needs a clean copy at a steady rate.
STV_TEST(perf_hit_throughput) {
  bring_up(env);
  const uint64_t window = cycles_or(env, 20000);
  const uint64_t run_in = 1000;
  const uint64_t set_lines = 32;
  const uint64_t slide = 250;
  const uint64_t lines = std::min<uint64_t>(set_lines + (run_in + window) / slide + 1, uint64_t(kSets));
  auto line_addr = [&](int t, uint64_t i) { return kTxRegion + uint64_t(t) * 0x10000 + i * kLineBytes; };

  // Resident and dirty
  for (int t = 0; t < 2; ++t)
    for (uint64_t i = 0; i < lines; ++i) env.core.load(t, line_addr(t, i));
  env.wait_idle(200000);
  for (int t = 0; t < 2; ++t)
    for (uint64_t i = 0; i < lines; ++i) env.core.store(t, line_addr(t, i) + 8 * (i & 7), 0xd1e7000000ull | i);
  env.wait_idle(200000);
  env.do_tx(0, OP_TXBEGIN);
  env.do_tx(1, OP_TXBEGIN);

  // Random hits in the sliding set
  uint64_t stream_start = env.cycle();
  auto word = [&](int t) {
    uint64_t first = std::min<uint64_t>((env.cycle() - stream_start) / slide, lines - set_lines);
    return line_addr(t, first + env.rng.below(set_lines)) + 8 * env.rng.below(8);
  };
  env.core.stream = [&](int t, bool store) -> OpP {
    if (!store) return env.core.load(t, word(t));
    // A store waits behind an earlier load of its word, which could still be
    // replayed, so another word is chosen instead
    for (int tries = 0; tries < 8; ++tries) {
      uint64_t a = word(t);
      if (!env.core.load_pending(t, a)) return env.core.store(t, a, env.rng.next() | 1);
    }
    return nullptr;
  };
  env.run(run_in);

  // Port 1 loads that meet port 0 on another word of its bank
  uint64_t bank_conflicts = 0;
  env.per_cycle = [&](uint64_t) {
    const DutInputs& in = env.in_;
    if (!in.ld_valid[0] || !in.ld_valid[1] || !env.out_.ld_ready[0] || !env.out_.ld_ready[1]) return;
    uint64_t word0 = in.ld[0].addr >> 3, word1 = in.ld[1].addr >> 3;
    bank_conflicts += (word0 & 15) == (word1 & 15) && word0 != word1;
  };

  uint64_t start = env.cycle();
  uint64_t loads0 = env.core.loads_ok, stores0 = env.core.stores_accepted;
  uint64_t copies0 = env.home.stats().l1_reqs[REQ_WB_KEEP_EXCL];
  uint64_t idle0 = env.core.load_slots_idle, replays0 = env.core.loads_replayed;
  uint64_t store_idle0 = env.core.store_slots_idle;
  uint64_t load_stalls0 = env.core.load_stalls, store_stalls0 = env.core.store_stalls;
  env.run(window);
  env.per_cycle = nullptr;
  uint64_t used = env.cycle() - start;
  uint64_t loads = env.core.loads_ok - loads0;
  uint64_t stores = env.core.stores_accepted - stores0;
  uint64_t copies = env.home.stats().l1_reqs[REQ_WB_KEEP_EXCL] - copies0;
  env.core.stream = nullptr;

  // Figures
  double load_rate = double(loads) / double(used);
  double store_rate = double(stores) / double(used);
  printf("perf_hit_throughput: %llu idle load slots, %llu idle store slots, %llu load replays (%llu port-1 bank "
         "conflicts), %llu load-port stalls, %llu store-port stalls in the window\n",
         (unsigned long long)(env.core.load_slots_idle - idle0),
         (unsigned long long)(env.core.store_slots_idle - store_idle0),
         (unsigned long long)(env.core.loads_replayed - replays0), (unsigned long long)bank_conflicts,
         (unsigned long long)(env.core.load_stalls - load_stalls0),
         (unsigned long long)(env.core.store_stalls - store_stalls0));
  printf("perf_hit_throughput: %.3f loads/cycle, %.3f stores/cycle over %llu cycles, %llu clean copies "
         "(%.4f copies per store, %.1f stores per copied line, %llu lines per thread)\n",
         load_rate, store_rate, (unsigned long long)used, (unsigned long long)copies,
         stores ? double(copies) / double(stores) : 0.0, copies ? double(stores) / double(copies) : 0.0,
         (unsigned long long)lines);
  EXPECT(env, copies > 0, "no clean copy in the window, the stream did not reach its dirty lines");
  EXPECT(env, load_rate >= 1.9, "hit throughput %.3f loads/cycle, target 1.9", load_rate);
  EXPECT(env, store_rate >= 1.0, "store throughput %.3f stores/cycle, target 1", store_rate);

  // Close both transactions
  env.run_until([&] { return env.core.loads_in_flight(0) == 0 && env.core.loads_in_flight(1) == 0 &&
                             env.core.idle(); }, 20000, "the stream to drain");
  for (int t = 0; t < 2; ++t) {
    OpP end = env.do_tx(t, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_OK, "thread %d: TXEND after the stream returned status %d cause %s", t,
           end->tx_rsp.status, cause_name(end->tx_rsp.cause));
  }
}

// =============================================================================
// Abort latency
// =============================================================================
namespace {
void abort_latency(Env& env, int lines) {
  bring_up(env);
  env.do_tx(0, OP_TXBEGIN);
  for (int i = 0; i < lines; ++i) env.core.store(0, kTxRegion + 0x40 * uint64_t(i), 0xab00 + uint64_t(i));
  env.run_until([&] { return env.core.idle(0); }, 400000, "the write set to fill");
  env.run(400);
  EXPECT(env, !env.ref.thread(0).doomed, "the transaction aborted while its write set was built");
  uint64_t sent = 0;
  auto prev = env.home.on_snoop_sent;
  env.home.on_snoop_sent = [&](uint64_t c, const FabSnp& s) {
    if (!sent) sent = c;
    prev(c, s);
  };
  env.home.send_snoop_to_l1(SNP_INV, line_of(kTxRegion + 0x40 * uint64_t(lines / 2)), env.cycle());
  env.run_until([&] { return env.ref.thread(0).doomed; }, 2000, "the abort note");
  uint64_t latency = env.ref.thread(0).doom_cycle - sent;
  printf("abort latency at a write set of %d lines: %llu cycles from snoop accept to abort note\n", lines,
         (unsigned long long)latency);
  EXPECT(env, sent && latency <= 12, "abort latency %llu cycles at %d lines, target 12", (unsigned long long)latency,
         lines);
  env.do_tx(0, OP_TXEND);
}
}  // namespace

STV_TEST(perf_abort_latency_1) { abort_latency(env, 1); }
STV_TEST(perf_abort_latency_400) { abort_latency(env, 400); }

// =============================================================================
// Progress under contention
// =============================================================================
// Both threads and seven agents run constrained read-modify-write
// transactions on one line. Every escalated transaction must commit within
// five attempts.
STV_TEST(progress_one_line) {
  bring_up(env);
  const uint64_t hot = kTxRegion + 0x1000;
  AgentConfig ac;
  ac.hot_lines = {line_of(hot)};
  ac.shared_lines = {line_of(hot)};
  ac.conflict = 1.0;
  ac.constrained_p = 1.0;
  ac.plain_p = 0.0;
  ac.tx_min = 2;
  ac.tx_max = 3;
  ac.write_p = 0.5;
  ac.think_min = 5;
  ac.think_max = 40;
  env.add_agents(7, ac);

  int attempts[2] = {0, 0};
  bool escalated[2] = {false, false};
  int worst = 0;
  uint64_t escalated_commits = 0;
  uint64_t ended = 0;
  env.per_cycle = [&](uint64_t) {
    for (int t = 0; t < 2; ++t) {
      if (!env.core.idle(t)) continue;
      const RefThread& th = env.ref.thread(t);
      if (th.depth > 0) continue;
      env.core.txop(t, OP_TXBEGIN, true);
      env.core.load(t, hot + 8 * uint64_t(t));
      env.core.store(t, hot + 8 * uint64_t(t), env.rng.next() | 1);
      env.core.txop(t, OP_TXEND);
    }
  };
  env.core.on_tx_rsp = [&](uint64_t c, const OpP& op) {
    env.ref.tx_response(c, op);
    int t = op->thread;
    if (op->st.op == OP_TXBEGIN && op->tx_rsp.depth == 1) {
      ++attempts[t];
      escalated[t] = env.ref.thread(t).escalated;
    }
    if (op->st.op == OP_TXEND || op->st.op == OP_TXABORT) {
      if (op->tx_rsp.status == TX_OK) {
        if (escalated[t]) {
          ++escalated_commits;
          worst = std::max(worst, attempts[t]);
        }
        attempts[t] = 0;
        ++ended;
      }
    }
  };
  // A doomed attempt is closed by its own TXEND, which returns ABORTED
  env.run(cycles_or(env, 150000));
  env.stop_agents();
  env.per_cycle = nullptr;
  env.run_until([&] { return env.core.idle() && env.agents_quiet(); }, 100000, "contention to drain");
  int agent_worst = 0;
  uint64_t agent_esc = 0;
  for (auto& a : env.agents) {
    agent_worst = std::max(agent_worst, a->stats().max_attempts_escalated);
    agent_esc += a->stats().escalated_commits;
  }
  printf("progress_one_line: L1 commits %llu, escalated L1 commits %llu (worst %d attempts), agent escalated commits "
         "%llu (worst %d attempts), tokens granted %llu\n",
         (unsigned long long)ended, (unsigned long long)escalated_commits, worst, (unsigned long long)agent_esc,
         agent_worst, (unsigned long long)env.home.stats().tokens_granted);
  EXPECT(env, ended > 0, "the L1 threads never committed on the contended line");
  EXPECT(env, worst <= 5, "an escalated L1 transaction took %d attempts, target 5", worst);
  EXPECT(env, agent_worst <= 5, "an escalated agent transaction took %d attempts, target 5", agent_worst);
}
