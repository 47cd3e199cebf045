// =============================================================================
// meeting.cpp : requests that meet on one address or resource
// =============================================================================
#include "env.h"

using namespace stv;

namespace {

constexpr uint64_t kBase = 0x80080000ull;

void bring_up(Env& env) {
  env.reset(8);
  env.run(40);
}

}  // namespace

// A snoop sent in each cycle around the commit of a transaction that wrote
// its line. TXEND OK means the snoop saw the committed data, ABORTED the
// pre-transaction data, and the monitors reject any mix.
STV_TEST(meet_snoop_commit) {
  bring_up(env);
  int committed = 0, aborted = 0;
  for (int offset = -8; offset < 6 && !Log::get().stopped(); ++offset) {
    uint64_t a = kBase + 0x40 * uint64_t(offset + 8);
    env.do_store(0, a, 0x100 + uint64_t(offset + 8));
    env.wait_idle();
    env.do_tx(0, OP_TXBEGIN);
    env.do_store(0, a, 0xc0de0000 + uint64_t(offset + 8));
    env.do_store(0, a + 8, 0xc0df0000 + uint64_t(offset + 8));
    env.do_tx(0, OP_TXSTAT);
    OpP e;
    if (offset < 0) {
      env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
      env.run(uint64_t(-offset));
      e = env.core.txop(0, OP_TXEND);
    } else {
      e = env.core.txop(0, OP_TXEND);
      env.run(uint64_t(offset));
      env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
    }
    env.wait(e);
    (e->tx_rsp.status == TX_OK ? committed : aborted)++;
    env.wait_idle();
    env.do_load(1, a);
    env.do_load(1, a + 8);
  }
  printf("meet_snoop_commit: %d committed, %d aborted\n", committed, aborted);
}

// Both threads read one line, and one SNP_INV aborts both
STV_TEST(meet_both_threads_abort) {
  bring_up(env);
  env.do_load(0, kBase);
  env.do_tx(0, OP_TXBEGIN);
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(0, kBase);
  env.do_load(1, kBase + 8);
  env.home.send_snoop_to_l1(SNP_INV, line_of(kBase), env.cycle());
  env.run_until([&] { return env.ref.thread(0).doomed && env.ref.thread(1).doomed; }, 400, "both abort notes");
  OpP e0 = env.do_tx(0, OP_TXEND);
  OpP e1 = env.do_tx(1, OP_TXEND);
  EXPECT(env, e0->tx_rsp.cause == CAUSE_CONFLICT_EXT && e1->tx_rsp.cause == CAUSE_CONFLICT_EXT,
         "causes %s and %s", cause_name(e0->tx_rsp.cause), cause_name(e1->tx_rsp.cause));
}

// TXABORT and a conflicting snoop for one thread, at several offsets
STV_TEST(meet_txabort_conflict) {
  bring_up(env);
  for (int offset = 0; offset < 8 && !Log::get().stopped(); ++offset) {
    uint64_t a = kBase + 0x1000 + 0x40 * uint64_t(offset);
    env.do_tx(0, OP_TXBEGIN);
    env.do_load(0, a);
    OpP ab = env.core.txop(0, OP_TXABORT, false, uint8_t(0x40 + offset));
    env.run(uint64_t(offset));
    env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
    env.wait(ab);
    EXPECT(env, ab->tx_rsp.status == TX_ABORTED && ab->tx_rsp.depth == 0, "TXABORT answered %d depth %d",
           ab->tx_rsp.status, ab->tx_rsp.depth);
    EXPECT(env, ab->tx_rsp.cause == CAUSE_EXPLICIT || ab->tx_rsp.cause == CAUSE_CONFLICT_EXT, "cause %s",
           cause_name(ab->tx_rsp.cause));
    env.wait_idle();
  }
}

// Two misses to one line in one cycle share one MSHR and one request
STV_TEST(meet_two_misses_one_line) {
  bring_up(env);
  uint64_t r0 = env.home.stats().l1_reqs[REQ_RD_SHARED];
  uint64_t u0 = env.home.stats().l1_reqs[REQ_RD_UNIQUE];
  OpP a = env.core.load(0, kBase + 0x2000, SIZE_8, 0);
  OpP b = env.core.load(1, kBase + 0x2008, SIZE_8, 1);
  env.wait(a);
  env.wait(b);
  EXPECT(env, a->accept_cycle == b->accept_cycle, "the two loads were not accepted together");
  EXPECT(env, env.home.stats().l1_reqs[REQ_RD_SHARED] - r0 == 1, "two loads to one line sent %llu RD_SHARED",
         (unsigned long long)(env.home.stats().l1_reqs[REQ_RD_SHARED] - r0));
  // A store and a load of one missing line in one cycle: one RD_UNIQUE
  OpP ld = env.core.load(1, kBase + 0x2040, SIZE_8, 0);
  OpP st = env.core.store(0, kBase + 0x2048, 0x5);
  env.wait(ld);
  env.wait_idle();
  EXPECT(env, ld->first_accept == st->accept_cycle, "the load and the store were not accepted together");
  EXPECT(env, env.home.stats().l1_reqs[REQ_RD_UNIQUE] - u0 == 1 &&
                  env.home.stats().l1_reqs[REQ_RD_SHARED] - r0 == 1,
         "a load and a store to one missing line sent %llu RD_UNIQUE and %llu more RD_SHARED",
         (unsigned long long)(env.home.stats().l1_reqs[REQ_RD_UNIQUE] - u0),
         (unsigned long long)(env.home.stats().l1_reqs[REQ_RD_SHARED] - r0 - 1));
}

// An UPGRADE whose shared line is invalidated meanwhile is answered with data
STV_TEST(meet_upgrade_invalidated) {
  bring_up(env);
  env.home.config().grant_e_alone = false;
  for (int i = 0; i < 8 && !Log::get().stopped(); ++i) {
    uint64_t a = kBase + 0x3000 + 0x40 * uint64_t(i);
    env.do_load(0, a);
    OpP st = env.core.store(0, a, 0xa000 + uint64_t(i));
    env.run(uint64_t(i));
    env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
    env.wait(st);
    env.wait_idle();
    env.do_load(1, a);
  }
  EXPECT(env, env.home.stats().l1_reqs[REQ_UPGRADE] >= 1, "no UPGRADE was sent for stores to shared lines");
}

// RSP_RETRY from the home node: the MSHR asks again, no load fails
STV_TEST(meet_home_retry) {
  bring_up(env);
  env.home.config().retry_l1 = 0.5;
  std::vector<OpP> ops;
  for (int i = 0; i < 24; ++i) ops.push_back(env.core.load(i & 1, kBase + 0x4000 + 0x40 * uint64_t(i)));
  for (int i = 0; i < 8; ++i) env.core.store(0, kBase + 0x5000 + 0x40 * uint64_t(i), 0x99 + uint64_t(i));
  for (auto& op : ops) env.wait(op, 40000);
  env.wait_idle(40000);
  env.home.config().retry_l1 = 0.0;
  for (auto& op : ops)
    EXPECT(env, op->ld_rsp.status == LD_OK, "load 0x%llx ended %s", (unsigned long long)op->ld.addr,
           status_name(op->ld_rsp.status));
  EXPECT(env, env.home.stats().retries_to_requesters > 0, "the home node sent no RSP_RETRY");
  for (int i = 0; i < 8; ++i) env.do_load(1, kBase + 0x5000 + 0x40 * uint64_t(i));
}

// A full store queue holds its thread's ready low; the other thread goes on
STV_TEST(meet_full_store_queue) {
  bring_up(env);
  for (int i = 0; i < 12; ++i) env.core.store(0, kBase + 0x6000 + 0x40 * uint64_t(i), 0x300 + uint64_t(i));
  uint64_t low = 0, other = 0;
  for (int c = 0; c < 200 && !Log::get().stopped(); ++c) {
    if (c == 20)
      for (int i = 0; i < 4; ++i) env.core.store(1, kBase + 0x7000 + 8 * uint64_t(i), 0x400 + uint64_t(i));
    env.tick();
    if (!env.out_.st_ready[0]) {
      ++low;
      if (env.out_.st_ready[1]) ++other;
    }
  }
  EXPECT(env, low > 0, "12 stores to missing lines never filled the store queue");
  EXPECT(env, other > 0, "thread 1's store port was not ready while thread 0's queue was full");
  env.wait_idle(40000);
  for (int i = 0; i < 12; ++i) env.do_load(1, kBase + 0x6000 + 0x40 * uint64_t(i));
}

// A snoop to a line whose writeback is in flight gets the newest data
STV_TEST(meet_snoop_writeback_in_flight) {
  bring_up(env);
  env.home.config().latency_min = 150;
  env.home.config().latency_max = 250;
  const uint64_t stride = uint64_t(kSets) * kLineBytes;
  for (int i = 0; i < kWays + 4 && !Log::get().stopped(); ++i) {
    env.core.store(0, kBase + stride * uint64_t(i), 0x700 + uint64_t(i));
    if (i >= kWays) env.home.send_snoop_to_l1(SNP_INV, line_of(kBase + stride * uint64_t(i - kWays)), env.cycle());
  }
  env.wait_idle(100000);
  for (int i = 0; i < kWays + 4; ++i) env.do_load(1, kBase + stride * uint64_t(i));
}

// A written line is evicted to the victim buffer while a snoop for it is on
// its way: the snoop finds it in the L1 or the buffer, and the writer aborts
STV_TEST(meet_w_eviction_invalidate) {
  bring_up(env);
  const uint64_t stride = uint64_t(kSets) * kLineBytes;
  for (int offset = 0; offset < 6 && !Log::get().stopped(); ++offset) {
    uint64_t base = kBase + 0x10000 + 0x40 * uint64_t(offset);
    env.do_tx(0, OP_TXBEGIN);
    for (int i = 0; i < kWays; ++i) env.do_store(0, base + stride * uint64_t(i), 0xe00 + uint64_t(i));
    env.do_tx(0, OP_TXSTAT);
    // The ninth line evicts one of the eight, and every one of them is snooped
    env.core.store(0, base + stride * uint64_t(kWays), 0xe99);
    env.run(uint64_t(offset));
    for (int i = 0; i < kWays; ++i) env.home.send_snoop_to_l1(SNP_INV, line_of(base + stride * uint64_t(i)), env.cycle());
    env.run_until([&] { return env.ref.thread(0).doomed; }, 2000, "the abort of the writer");
    OpP e = env.do_tx(0, OP_TXEND);
    EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CONFLICT_EXT,
           "offset %d: TXEND %d cause %s", offset, e->tx_rsp.status, cause_name(e->tx_rsp.cause));
    env.wait_idle();
    for (int i = 0; i <= kWays; ++i) env.do_load(1, base + stride * uint64_t(i));
  }
}
