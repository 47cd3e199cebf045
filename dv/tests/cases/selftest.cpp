// =============================================================================
// selftest.cpp : the home node and agents on their own, the L1 held in reset
// =============================================================================
#include "env.h"
#include "traffic.h"

using namespace stv;

// The agents share the fabric without the L1, so every serializability and
// coherence failure here is one of the harness itself.
STV_TEST(harness_fabric_agents) {
  env.hold_reset(true);
  TrafficConfig tc;
  Traffic traffic(env, tc, env.opt.seed);
  AgentConfig ac = traffic.agent_config(0.4);
  ac.read_lines.clear();
  env.add_agents(7, ac);
  env.run(env.opt.cycles_given ? env.opt.cycles : 60000);
  env.stop_agents();
  if (!env.run_until([&] { return env.agents_quiet(); }, 100000, "the agents to stop")) {
    for (auto& a : env.agents) fprintf(stderr, "%s\n", a->describe().c_str());
    fprintf(stderr, "token holder %d\n", env.home.token_holder());
  }
  env.run_until([&] { return env.home.idle(); }, 100000, "the fabric to go idle");
  uint64_t commits = 0, aborts = 0, esc = 0, esc_aborts = 0, plain = 0, retries = 0;
  int worst = 0;
  for (auto& a : env.agents) {
    commits += a->stats().commits;
    aborts += a->stats().aborts;
    esc += a->stats().escalated_commits;
    esc_aborts += a->stats().escalated_aborts;
    plain += a->stats().plain_ops;
    retries += a->stats().retries_sent;
    worst = std::max(worst, a->stats().max_attempts_escalated);
  }
  printf("harness_fabric_agents: %llu commits, %llu aborts, %llu plain accesses, %llu escalated commits and %llu "
         "escalated aborts (worst %d attempts), %llu RETRY answers, %llu serial commits, %llu reads checked\n",
         (unsigned long long)commits, (unsigned long long)aborts, (unsigned long long)plain, (unsigned long long)esc,
         (unsigned long long)esc_aborts, worst, (unsigned long long)retries,
         (unsigned long long)env.serial.commits(), (unsigned long long)env.serial.checked_reads());
  EXPECT(env, commits > 100, "only %llu agent transactions committed", (unsigned long long)commits);
  EXPECT(env, worst <= 5, "an escalated agent transaction took %d attempts", worst);
}

// Each check of the harness is shown to fire: the DUT's output is corrupted
// once, and the run must report a failure. The test passes when it does.
namespace {

void sabotaged_run(Env& env, Env::Sabotage kind, const char* what) {
  env.sabotage = kind;
  env.reset(8);
  env.run(40);
  const uint64_t a = 0x80030000ull;
  env.do_store(0, a, 0x1);
  env.do_load(1, a + 0x40);
  env.do_tx(0, OP_TXBEGIN);
  env.do_load(0, a);
  env.do_store(0, a + 8, 0x2);
  env.do_tx(0, OP_TXEND);
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(1, a + 16);
  env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
  env.run(300);
  if (env.ref.thread(1).depth > 0) env.do_tx(1, OP_TXEND);
  env.wait_idle();
  bool caught = Log::get().failed();
  bool applied = env.sabotage_done > 0;
  Log::get().clear();
  EXPECT(env, applied, "harness: the %s corruption was never applied", what);
  EXPECT(env, caught, "harness: a corrupted %s went unnoticed", what);
}

}  // namespace

STV_TEST(harness_catches_load_data) { sabotaged_run(env, Env::SABOTAGE_LOAD, "load data word"); }
STV_TEST(harness_catches_tx_status) { sabotaged_run(env, Env::SABOTAGE_TX_STATUS, "TXEND status"); }
STV_TEST(harness_catches_lost_note) { sabotaged_run(env, Env::SABOTAGE_NOTE, "abort note"); }
STV_TEST(harness_catches_wdat_data) { sabotaged_run(env, Env::SABOTAGE_WDAT, "writeback or snoop data beat"); }
