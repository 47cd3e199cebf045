// =============================================================================
// pipe_superseded_copy_snoop.cpp : snoops while an aborted copy is in flight
// =============================================================================
#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x80120000ull;
}

// Thread 0 reads X in a transaction and stores to dirty X, which sends a
// clean copy whose RSP_COMP the home node holds for 3,000 cycles. Thread 1's
// plain store to word 0 of X follows 0 to 3 cycles later, aborts thread 0
// through its read set before the tracked store is performed, and is then
// performed into the line, so the copy is superseded. An SNP_SHARED and then
// an SNP_INV of X, both while the copy is held, must each be answered with
// data holding thread 1's word, because the line is the newest copy. After
// the copy's RSP_COMP memory must hold thread 1's word too. A round in which
// the plain store misses instead, because the tracked store was performed
// first and the abort invalidated the line, does not reach the case.
STV_TEST(pipe_superseded_copy_snoop) {
  bring_up(env);
  PortWatch watch(env);
  const int latency_min = env.home.config().latency_min;
  const int latency_max = env.home.config().latency_max;
  int reached = 0;
  for (int round = 0; round < 4 && !Log::get().stopped(); ++round) {
    const uint64_t x = kBase + kLineBytes * uint64_t(round);
    const uint64_t before = 0x6600000000000000ull | uint64_t(round);
    const uint64_t plain = 0x1717000000000000ull | uint64_t(round);

    // X dirty and written into its bank
    env.do_store(0, x, before);
    env.do_store(0, x + 8, before + 1);
    env.do_tx(0, OP_TXBEGIN);
    env.do_tx(0, OP_TXEND);
    env.wait_idle();

    // Copy held, plain store behind it
    const uint64_t from = env.cycle();
    env.home.config().latency_min = 3000;
    env.home.config().latency_max = 3000;
    env.do_tx(0, OP_TXBEGIN);
    env.do_load(0, x + 8);
    OpP tracked = env.do_store(0, x + 8, 0x5bad000000000000ull | uint64_t(round));
    OpP store = env.core.store(1, x, plain);
    store->not_before = tracked->accept_cycle + uint64_t(round);
    OpP stat = env.core.txop(1, OP_TXSTAT);
    env.run_until([&] { return watch.first(REQ_WB_KEEP_EXCL, line_of(x), from) != 0; }, 400, "the clean copy of X");
    env.run(4);
    env.home.config().latency_min = latency_min;
    env.home.config().latency_max = latency_max;
    const uint64_t copy_sent = watch.first(REQ_WB_KEEP_EXCL, line_of(x), from);
    env.run_until([&] { return env.ref.thread(0).doomed; }, 400, "the abort of thread 0");
    OpP end = env.do_tx(0, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.cause == CAUSE_CONFLICT_SIB,
           "round %d: thread 0 TXEND returned %d cause %s, ABORTED with CONFLICT_SIB expected", round,
           end->tx_rsp.status, cause_name(end->tx_rsp.cause));
    env.wait(stat, 4000);
    const bool superseded = stat->done && stat->done_cycle < copy_sent + 2500;
    reached += superseded;
    env.run(20);

    // Two snoops, both before the copy completes
    for (int op : {SNP_SHARED, SNP_INV}) {
      if (!superseded || Log::get().stopped()) break;
      const uint64_t asked = env.cycle();
      const PortWatch::Snoop& s = watch.snoop(line_of(x));
      env.home.send_snoop_to_l1(op, line_of(x), asked);
      env.run_until([&] { return s.sent >= asked && s.answered != 0; }, 400, "the snoop answer");
      env.run_until([&] { return s.beats == 2 || s.answer != SRSP_ACK_DATA; }, 400, "the snoop data");
      EXPECT(env, s.answered < copy_sent + 2500,
             "round %d: the snoop was answered in cycle %llu, after the held copy (sent in cycle %llu) could complete",
             round, (unsigned long long)s.answered, (unsigned long long)copy_sent);
      EXPECT(env, s.answer == SRSP_ACK_DATA && s.data.word[0] == plain,
             "round %d: %s answered %d with word 0 = 0x%llx while the superseded copy was in flight, ACK_DATA with "
             "0x%llx expected",
             round, op == SNP_SHARED ? "SNP_SHARED" : "SNP_INV", s.answer, (unsigned long long)s.data.word[0],
             (unsigned long long)plain);
      env.run(10);
    }

    // Memory after the copy's RSP_COMP
    env.home.send_snoop_to_l1(SNP_INV, line_of(x), env.cycle());
    env.wait_idle(10000);
    uint64_t held = env.home.memory(line_of(x)).word[0];
    EXPECT(env, held == plain, "round %d: memory holds 0x%llx for word 0 of X, 0x%llx expected", round,
           (unsigned long long)held, (unsigned long long)plain);
  }
  printf("pipe_superseded_copy_snoop: the plain store superseded a held copy in %d of 4 rounds\n", reached);
  EXPECT(env, reached > 0, "no round performed the plain store while the copy was held");
}
