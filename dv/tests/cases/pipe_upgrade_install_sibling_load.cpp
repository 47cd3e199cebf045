// =============================================================================
// pipe_upgrade_install_sibling_load.cpp : sibling read as an UPGRADE installs
// =============================================================================
#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x800f0000ull;
}

// Every read is granted shared, so thread 0's tracked store to X, a line it
// has read in its transaction, parks on an UPGRADE. Thread 1's tracked load
// of X is accepted 0 to 11 cycles after the grant reaches the port, which
// puts its lookup in each cycle of the install and of the store's replay.
// Thread 0 wrote X and thread 1 read it, so exactly one of the two must
// abort with CONFLICT_SIB, and a commit of thread 0 must leave its value.
STV_TEST(pipe_upgrade_install_sibling_load) {
  bring_up(env);
  env.home.config().grant_e_alone = false;
  PortWatch watch(env);
  int sibling_aborts = 0;
  for (int round = 0; round < 12 && !Log::get().stopped(); ++round) {
    const uint64_t x = kBase + kLineBytes * uint64_t(round);
    const uint64_t value = 0x0303000000000000ull | uint64_t(round);
    env.do_load(0, x + 8);
    env.wait_idle();

    // Reader and writer on one shared line
    env.do_tx(0, OP_TXBEGIN);
    env.do_tx(1, OP_TXBEGIN);
    env.do_load(0, x);
    const uint64_t from = env.cycle();
    OpP sibling_load;
    watch.each_cycle = [&](uint64_t c) {
      if (sibling_load || !watch.granted(line_of(x), from)) return;
      sibling_load = env.core.load(1, x + 16, SIZE_8, round & 1);
      sibling_load->not_before = c + 1 + uint64_t(round);
    };
    env.core.store(0, x, value);
    env.run_until([&] { return sibling_load != nullptr; }, 5000, "the grant of the UPGRADE");
    if (!sibling_load) break;
    EXPECT(env, watch.count(REQ_UPGRADE, line_of(x), from) == 1, "round %d: %d UPGRADE requests for X", round,
           watch.count(REQ_UPGRADE, line_of(x), from));
    env.wait(sibling_load);
    watch.each_cycle = nullptr;
    env.do_tx(0, OP_TXSTAT);

    // One of the two aborts
    OpP end1 = env.do_tx(1, OP_TXEND);
    OpP end0 = env.do_tx(0, OP_TXEND);
    bool ok0 = end0->tx_rsp.status == TX_OK;
    bool ok1 = end1->tx_rsp.status == TX_OK;
    EXPECT(env, ok0 != ok1, "round %d (load %llu cycles after the grant): thread 0 TXEND %d cause %s, thread 1 TXEND "
           "%d cause %s, exactly one abort expected", round,
           (unsigned long long)(sibling_load->accept_cycle - watch.granted(line_of(x), from)), end0->tx_rsp.status,
           cause_name(end0->tx_rsp.cause), end1->tx_rsp.status, cause_name(end1->tx_rsp.cause));
    const OpP& loser = ok0 ? end1 : end0;
    EXPECT(env, loser->tx_rsp.cause == CAUSE_CONFLICT_SIB, "round %d: thread %d aborted with %s, CONFLICT_SIB expected",
           round, ok0 ? 1 : 0, cause_name(loser->tx_rsp.cause));
    sibling_aborts += ok0 && !ok1;
    OpP after = env.do_load(1, x);
    if (ok0)
      EXPECT(env, after->ld_rsp.status == LD_OK && after->ld_rsp.data == value,
             "round %d: X reads %s 0x%llx after thread 0 committed 0x%llx", round, status_name(after->ld_rsp.status),
             (unsigned long long)after->ld_rsp.data, (unsigned long long)value);
    env.wait_idle();
  }
  printf("pipe_upgrade_install_sibling_load: the reader aborted in %d of 12 rounds, the writer in the rest\n",
         sibling_aborts);
}
