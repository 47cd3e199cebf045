// =============================================================================
// pipe_upgrade_install_sibling_load.cpp : sibling read as an UPGRADE installs
// =============================================================================
#include "model_steps.h"
#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x800f0000ull;
constexpr uint64_t kWindowBase = 0x800f8000ull;
constexpr uint64_t kDroppedBase = 0x800fc000ull;

// Holds the grant of every original UPGRADE and records its id
void hold_upgrades(Env& env, int& upgrade_id) {
  env.home.answer_rule = [&upgrade_id](int id, int op, bool repeat) {
    if (op != REQ_UPGRADE || repeat) return int(ANSWER_SEND);
    upgrade_id = id;
    return int(ANSWER_HOLD);
  };
}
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

// =============================================================================
// Upgraded line held in a RETRY window
// =============================================================================
// Thread 1 runs escalated and has read X. Thread 0's tracked store to X
// parks on an UPGRADE whose grant is held until thread 1 has read X, so its
// replay after the install conflicts with thread 1 inside the window and
// parks again until thread 1 commits. The store is not performed meanwhile,
// so X is outside thread 0's write set and thread 1's loads of X abort
// nothing. Both transactions must commit, and X must hold thread 0's value.
STV_TEST(pipe_upgrade_install_window) {
  bring_up(env);
  env.home.config().grant_e_alone = false;
  watch_token(env);
  FabricLog log(env);
  int upgrade_id = -1;
  hold_upgrades(env, upgrade_id);

  for (int round = 0; round < 4 && !Log::get().stopped(); ++round) {
    const uint64_t x = kWindowBase + kLineBytes * uint64_t(2 * round);
    const uint64_t other = x + kLineBytes;
    const uint64_t value = 0x0313000000000000ull | uint64_t(round);
    saturate_aborts(env, 1, other);
    env.do_load(0, x + 8);
    env.wait_idle();

    // Escalated reader
    env.do_tx(1, OP_TXBEGIN, true);
    EXPECT(env, env.ref.thread(1).escalated && env.home.token_holder() == kL1,
           "round %d: the constrained TXBEGIN of thread 1 did not escalate", round);

    // Writer parked on the UPGRADE
    env.do_tx(0, OP_TXBEGIN);
    env.do_load(0, x);
    const uint64_t from = env.cycle();
    upgrade_id = -1;
    env.core.store(0, x, value);
    env.run_until([&] { return upgrade_id >= 0 && env.home.held_answers(upgrade_id) > 0; }, 4000,
                  "the held grant of the UPGRADE");
    if (upgrade_id < 0) break;
    EXPECT(env, log.count(REQ_UPGRADE, line_of(x), from) == 1, "round %d: %d UPGRADE requests for X", round,
           log.count(REQ_UPGRADE, line_of(x), from));
    OpP first = env.do_load(1, x + 16);
    EXPECT(env, first->ld_rsp.status == LD_OK, "round %d: thread 1's first load of X returned %s", round,
           status_name(first->ld_rsp.status));

    // Install, then the replay parks in the window
    env.home.release_answers(upgrade_id);
    env.run_until([&] { return log.count(REQ_COMP_ACK, line_of(x), from) > 0; }, 2000, "the COMP_ACK of the UPGRADE");
    env.run(40);

    // Reads of the holder while the store waits
    for (int k = 0; k < 4; ++k) {
      OpP again = env.do_load(1, x + 8 * uint64_t(k));
      EXPECT(env, again->ld_rsp.status == LD_OK, "round %d: thread 1's load of word %d of X returned %s", round, k,
             status_name(again->ld_rsp.status));
    }

    // Thread 0's TX operations queue behind its parked store, so its state
    // is taken from the abort note instead of a TXSTAT
    env.run(20);
    EXPECT(env, !env.ref.thread(0).doomed, "round %d: thread 0 aborted with %s while its store to X was parked",
           round, cause_name(env.ref.thread(0).cause));

    // Both commit
    OpP end1 = env.do_tx(1, OP_TXEND);
    OpP end0 = env.do_tx(0, OP_TXEND);
    EXPECT(env, end1->tx_rsp.status == TX_OK, "round %d: thread 1 TXEND %d cause %s", round, end1->tx_rsp.status,
           cause_name(end1->tx_rsp.cause));
    EXPECT(env, end0->tx_rsp.status == TX_OK, "round %d: thread 0 TXEND %d cause %s", round, end0->tx_rsp.status,
           cause_name(end0->tx_rsp.cause));
    env.wait_idle();
    OpP after = env.do_load(1, x);
    const uint64_t want = env.serial.committed(x);
    EXPECT(env, after->ld_rsp.status == LD_OK && after->ld_rsp.data == want,
           "round %d: X reads %s 0x%llx, 0x%llx expected", round, status_name(after->ld_rsp.status),
           (unsigned long long)after->ld_rsp.data, (unsigned long long)want);
  }
  clear_rules(env);
  env.home.l1_escalated = nullptr;
}

// =============================================================================
// Upgrade granted after its store was dropped
// =============================================================================
// Thread 0 reads Q and X, and its tracked store to X parks on an UPGRADE
// whose grant is held. A snoop of Q aborts the transaction, which drops the
// store, and thread 0 begins a new transaction that never touches X. The
// grant then installs X exclusive without any store to perform, so X must
// stay outside thread 0's write set. Thread 1's tracked load of X must abort
// nobody, and both transactions must commit.
STV_TEST(pipe_upgrade_install_after_abort) {
  bring_up(env);
  env.home.config().grant_e_alone = false;
  FabricLog log(env);
  int upgrade_id = -1;
  hold_upgrades(env, upgrade_id);

  for (int round = 0; round < 4 && !Log::get().stopped(); ++round) {
    const uint64_t x = kDroppedBase + kLineBytes * uint64_t(2 * round);
    const uint64_t q = x + kLineBytes;

    // Store to X parked, then the transaction aborted
    env.do_tx(0, OP_TXBEGIN);
    env.do_load(0, q);
    env.do_load(0, x);
    const uint64_t from = env.cycle();
    upgrade_id = -1;
    env.core.store(0, x, 0x0323000000000000ull | uint64_t(round));
    env.run_until([&] { return upgrade_id >= 0 && env.home.held_answers(upgrade_id) > 0; }, 4000,
                  "the held grant of the UPGRADE");
    if (upgrade_id < 0) break;
    env.home.send_snoop_to_l1(SNP_INV, line_of(q), env.cycle());
    env.run_until([&] { return env.ref.thread(0).doomed; }, 2000, "the abort of thread 0");
    OpP closed = env.do_tx(0, OP_TXEND);
    EXPECT(env, closed->tx_rsp.status == TX_ABORTED && closed->tx_rsp.cause == CAUSE_CONFLICT_EXT,
           "round %d: TXEND after the snoop of Q returned %d cause %s", round, closed->tx_rsp.status,
           cause_name(closed->tx_rsp.cause));
    env.do_tx(0, OP_TXBEGIN);

    // Grant with nothing left to store
    env.home.release_answers(upgrade_id);
    env.run_until([&] { return log.count(REQ_COMP_ACK, line_of(x), from) > 0; }, 2000, "the COMP_ACK of the UPGRADE");
    env.run(20);

    // Sibling reader
    env.do_tx(1, OP_TXBEGIN);
    OpP read = env.do_load(1, x + 8);
    EXPECT(env, read->ld_rsp.status == LD_OK, "round %d: thread 1's load of X returned %s", round,
           status_name(read->ld_rsp.status));
    EXPECT(env, !env.ref.thread(0).doomed, "round %d: thread 0's transaction without X aborted with %s", round,
           cause_name(env.ref.thread(0).cause));
    OpP end1 = env.do_tx(1, OP_TXEND);
    OpP end0 = env.do_tx(0, OP_TXEND);
    EXPECT(env, end1->tx_rsp.status == TX_OK, "round %d: thread 1 TXEND %d cause %s", round, end1->tx_rsp.status,
           cause_name(end1->tx_rsp.cause));
    EXPECT(env, end0->tx_rsp.status == TX_OK, "round %d: thread 0's transaction without X ended %d cause %s", round,
           end0->tx_rsp.status, cause_name(end0->tx_rsp.cause));
    env.wait_idle();
  }
  env.home.answer_rule = nullptr;
}
