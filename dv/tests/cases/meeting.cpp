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

// The same meeting, checked on the whole line: after the snoop the home node
// holds both committed words when TXEND returned OK and both pre-transaction
// words when it returned ABORTED, never one of each
STV_TEST(meet_snoop_commit_whole_line) {
  bring_up(env);
  int committed = 0, aborted = 0;
  for (int round = 0; round < 28 && !Log::get().stopped(); ++round) {
    const int offset = round % 14 - 8;
    const uint64_t a = kBase + 0x8000 + 0x40 * uint64_t(round);
    const uint64_t old0 = 0x300 + uint64_t(round), old1 = 0x400 + uint64_t(round);
    const uint64_t new0 = 0xd0de0000 + uint64_t(round), new1 = 0xd0df0000 + uint64_t(round);
    env.do_store(0, a, old0);
    env.do_store(0, a + 8, old1);
    env.do_tx(0, OP_TXSTAT);
    env.wait_idle();
    env.do_tx(0, OP_TXBEGIN);
    env.do_store(0, a, new0);
    env.do_store(0, a + 8, new1);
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
    env.wait_idle();
    const bool ok = e->tx_rsp.status == TX_OK;
    (ok ? committed : aborted)++;
    const LineData& mem = env.home.memory(line_of(a));
    const uint64_t want0 = ok ? new0 : old0, want1 = ok ? new1 : old1;
    EXPECT(env, mem.word[0] == want0 && mem.word[1] == want1,
           "round %d (offset %d): TXEND %s, memory holds 0x%llx 0x%llx, 0x%llx 0x%llx expected", round, offset,
           ok ? "OK" : "ABORTED", (unsigned long long)mem.word[0], (unsigned long long)mem.word[1],
           (unsigned long long)want0, (unsigned long long)want1);
  }
  printf("meet_snoop_commit_whole_line: %d committed, %d aborted\n", committed, aborted);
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

// =============================================================================
// A store landing while its line is copied out
// =============================================================================
// Line X is dirty with no R or W bit. Thread 0's tracked store to X starts a
// clean copy, thread 1's untracked store to word 0 of X follows it by 1 to 16
// cycles, which spans the copy's read-out, and thread 0 then aborts. Thread
// 1's store must stay in the cache and reach memory, whichever of the two
// stores was performed first. A plain store performed between the copy and
// the tracked store's replay leaves X dirty again, so some rounds make a
// second copy. The plain store is handed to the core only in the cycle
// before it is due, because the core model can present a store-port op
// through its free store slot before its not_before cycle.
STV_TEST(meet_store_during_copy) {
  bring_up(env);
  env.home.config().latency_min = 60;
  env.home.config().latency_max = 120;
  int copies = 0, copied = 0;
  for (int round = 0; round < 32 && !Log::get().stopped(); ++round) {
    const int offset = round % 16;
    const uint64_t x = kBase + 0x20000 + 0x40 * uint64_t(round);
    const uint64_t own = x + 8 * uint64_t(round / 16);
    for (int w = 0; w < 2; ++w) env.do_store(0, x + 8 * uint64_t(w), 0x2000 + 0x10 * uint64_t(round) + uint64_t(w));
    env.do_tx(0, OP_TXSTAT);
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    uint64_t copies0 = env.home.stats().l1_reqs[REQ_WB_KEEP_EXCL];

    env.do_tx(0, OP_TXBEGIN);
    OpP tracked = env.core.store(0, own, 0x5500 + uint64_t(round));
    env.run_until([&] { return tracked->accepted; }, 200, "the tracked store to be accepted");
    env.run(uint64_t(offset));
    OpP plain = env.core.store(1, x, 0x7700 + uint64_t(round));
    env.wait(plain);
    env.run(uint64_t(offset % 4));
    OpP abort = env.do_tx(0, OP_TXABORT, false, uint8_t(round));
    EXPECT(env, abort->tx_rsp.status == TX_ABORTED, "round %d: TXABORT answered %d", round, abort->tx_rsp.status);
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    // A copy REQ offered in the abort's cycle is withdrawn over the rollback
    // wait and sent after it, when the fabric may already look idle
    env.run(8);
    env.wait_idle();
    copied += env.home.stats().l1_reqs[REQ_WB_KEEP_EXCL] > copies0;
    copies += int(env.home.stats().l1_reqs[REQ_WB_KEEP_EXCL] - copies0);

    // The cache holds thread 1's word and the pre-transaction word 1
    for (int t = 0; t < 2; ++t) {
      OpP word0 = env.do_load(t, x);
      OpP word1 = env.do_load(t, x + 8);
      EXPECT(env, word0->ld_rsp.status == LD_OK && word1->ld_rsp.status == LD_OK, "round %d: loads returned %s and %s",
             round, status_name(word0->ld_rsp.status), status_name(word1->ld_rsp.status));
    }

    // Memory holds them once the line is taken away
    env.home.send_snoop_to_l1(SNP_INV, line_of(x), env.cycle());
    env.wait_idle();
    for (int w = 0; w < 2; ++w) {
      uint64_t want = env.serial.committed(x + 8 * uint64_t(w));
      uint64_t got = env.home.memory(line_of(x)).word[w];
      EXPECT(env, got == want, "round %d (offset %d): memory word %d of line 0x%llx holds 0x%llx, 0x%llx expected",
             round, offset, w, (unsigned long long)x, (unsigned long long)got, (unsigned long long)want);
    }
  }
  printf("meet_store_during_copy: %d clean copies in 32 rounds\n", copies);
  EXPECT(env, copied == 32, "only %d of 32 tracked stores to a dirty line without W sent WB_KEEP_EXCL", copied);
}

// =============================================================================
// A tracked load hitting the line chosen as the eviction victim
// =============================================================================
// Eight dirty lines fill a set, and an untracked miss of thread 1 to a ninth
// line makes the least recently used one (line 0) the victim. Thread 0's
// tracked load of line 0 is issued at a different distance from the miss in
// each round, so that in some round it hits in the cycle the victim is
// chosen. Whatever the order, once the load has returned data, an SNP_INV of
// line 0 must abort thread 0, from the L1 line or from the signature.
STV_TEST(meet_victim_tracked_load) {
  bring_up(env);
  const uint64_t stride = uint64_t(kSets) * kLineBytes;
  env.home.config().latency_min = 40;
  env.home.config().latency_max = 40;
  env.home.config().beat_swap = 0.0;
  std::map<uint64_t, std::pair<int, uint64_t>> writebacks;  // line -> (op, cycle)
  env.home.on_l1_request = [&](uint64_t c, const FabReq& q) {
    if (q.op >= REQ_WB_FULL && q.op <= REQ_WB_KEEP_SHARED && !q.resend) writebacks[q.line] = {q.op, c};
  };
  int full = 0, shared = 0, near = 0, hits = 0;
  for (int round = 0; round < 96 && !Log::get().stopped(); ++round) {
    const uint64_t base = kBase + 0x30000 + 0x40 * uint64_t(round);
    const uint64_t line0 = line_of(base);
    for (int i = 0; i < kWays; ++i) env.do_store(1, base + stride * uint64_t(i), 0x9000 + uint64_t(16 * round + i));
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    for (int i = 0; i < kWays; ++i) env.do_load(1, base + stride * uint64_t(i));

    env.do_tx(0, OP_TXBEGIN);
    OpP miss = env.core.load(1, base + stride * uint64_t(kWays));
    env.run_until([&] { return miss->accepted; }, 200, "the ninth line's load to be accepted");
    OpP tracked = env.core.load(0, base);
    tracked->not_before = env.cycle() + 30 + uint64_t(round % 48);
    env.wait(miss);
    env.wait(tracked);
    const bool read = tracked->ld_rsp.status == LD_OK;
    auto wb = writebacks.find(line0);
    if (wb != writebacks.end()) {
      (wb->second.first == REQ_WB_KEEP_SHARED ? shared : full)++;
      uint64_t gap = wb->second.second > tracked->first_accept ? wb->second.second - tracked->first_accept
                                                                : tracked->first_accept - wb->second.second;
      if (gap <= 4) ++near;
      // A hit accepted before the line's writeback left: it met the eviction
      if (read && tracked->replays == 0 && tracked->first_accept <= wb->second.second) ++hits;
    }

    env.home.send_snoop_to_l1(SNP_INV, line0, env.cycle());
    if (read) env.run_until([&] { return env.ref.thread(0).doomed; }, 2000, "the abort of the reader");
    env.wait_idle();
    OpP e = env.do_tx(0, OP_TXEND);
    if (read)
      EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CONFLICT_EXT &&
                      e->tx_rsp.conflict_addr == base,
             "round %d: line 0 read (replays %d) and evicted (%s), then invalidated: TXEND %d cause %s address 0x%llx",
             round, tracked->replays, wb != writebacks.end() ? req_name(wb->second.first) : "not evicted",
             e->tx_rsp.status, cause_name(e->tx_rsp.cause), (unsigned long long)e->tx_rsp.conflict_addr);
    writebacks.clear();
  }
  env.home.on_l1_request = nullptr;
  printf("meet_victim_tracked_load: line 0 evicted as WB_FULL %d and WB_KEEP_SHARED %d times, %d loads within 4 "
         "cycles of the writeback, %d hits before the writeback\n",
         full, shared, near, hits);
  EXPECT(env, full + shared >= 48, "line 0 was the victim in only %d of 96 rounds", full + shared);
  EXPECT(env, hits >= 1, "no tracked load hit line 0 before its writeback left");
}

// =============================================================================
// A partial store ahead of a clean copy
// =============================================================================
// Thread 0's plain partial store to word 1 of a dirty line X is accepted from
// 4 cycles before to 4 cycles after thread 1's tracked store to word 0, so it
// is in S2 or still in the store data buffer (read, merge and write) when the
// copy engine takes the tracked store's request. In half of the rounds the
// thread of the first store meanwhile loads word 1 of another line on the
// same bank through both ports, which holds the partial store's bank write
// back. Thread 1 then aborts, which invalidates X, so memory must hold
// thread 0's store in word 1 and the pre-transaction word 0.
STV_TEST(meet_partial_store_during_copy) {
  bring_up(env);
  constexpr int kOffsets = 8;
  int copies = 0;
  for (int round = 0; round < 2 * kOffsets && !Log::get().stopped(); ++round) {
    const int step = round % kOffsets;
    const int offset = step < kOffsets / 2 ? step - kOffsets / 2 : step - kOffsets / 2 + 1;
    const bool busy_bank = round >= kOffsets;
    const uint64_t x = kBase + 0x28000 + 0x80 * uint64_t(round);
    const uint64_t other = x + 0x1000;
    for (int w = 0; w < 2; ++w) env.do_store(0, x + 8 * uint64_t(w), 0x6000 + 0x10 * uint64_t(round) + uint64_t(w));
    env.do_load(0, other + 8);
    env.do_tx(0, OP_TXSTAT);
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    const uint64_t copies0 = env.home.stats().l1_reqs[REQ_WB_KEEP_EXCL];
    env.do_tx(1, OP_TXBEGIN);

    // Plain partial store and tracked store, in either order
    const uint64_t partial = 0x0000000089abcdefull ^ (uint64_t(round) << 24);
    const int first_thread = offset < 0 ? 0 : 1;
    OpP first = offset < 0 ? env.core.store(0, x + 8, partial, 0x0f) : env.core.store(1, x, 0x8800 + uint64_t(round));

    // Both load ports on the bank of word 1, behind the first store
    if (busy_bank)
      for (int k = 0; k < 24; ++k) env.core.load(first_thread, other + 8, SIZE_8, k & 1);

    env.run_until([&] { return first->accepted; }, 200, "the first store to be accepted");
    env.run(uint64_t(offset < 0 ? -offset : offset) - 1);
    OpP second = offset < 0 ? env.core.store(1, x, 0x8800 + uint64_t(round)) : env.core.store(0, x + 8, partial, 0x0f);
    env.wait(second);
    const OpP& tracked = offset < 0 ? second : first;
    const OpP& plain = offset < 0 ? first : second;
    const long gap = long(plain->accept_cycle) - long(tracked->accept_cycle);

    // Copy read out before the abort, which would cancel it
    for (int k = 0; k < 400 && env.home.stats().l1_reqs[REQ_WB_KEEP_EXCL] == copies0; ++k) env.tick();
    env.run(20);
    OpP abort = env.do_tx(1, OP_TXABORT, false, uint8_t(round));
    EXPECT(env, abort->tx_rsp.status == TX_ABORTED, "round %d: TXABORT answered %d", round, abort->tx_rsp.status);
    env.do_tx(0, OP_TXSTAT);
    env.wait_idle();
    copies += int(env.home.stats().l1_reqs[REQ_WB_KEEP_EXCL] - copies0);

    // Memory once the line is taken away
    env.home.send_snoop_to_l1(SNP_INV, line_of(x), env.cycle());
    env.wait_idle();
    for (int w = 0; w < 2; ++w) {
      const uint64_t want = env.serial.committed(x + 8 * uint64_t(w));
      const uint64_t got = env.home.memory(line_of(x)).word[w];
      EXPECT(env, got == want, "round %d (plain store %ld cycles after the tracked one%s): memory word %d of line "
             "0x%llx holds 0x%llx, 0x%llx expected", round, gap, busy_bank ? ", bank busy" : "", w,
             (unsigned long long)x, (unsigned long long)got, (unsigned long long)want);
    }
    env.do_load(0, x + 8);
  }
  printf("meet_partial_store_during_copy: %d clean copies in %d rounds\n", copies, 2 * kOffsets);
  EXPECT(env, copies >= kOffsets, "only %d of %d tracked stores to a dirty line sent WB_KEEP_EXCL", copies,
         2 * kOffsets);
}
