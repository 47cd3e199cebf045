// =============================================================================
// basic.cpp : hits, misses, fills, commit and abort
// =============================================================================
#include "env.h"

using namespace stv;

namespace {

constexpr uint64_t kBase = 0x80001000ull;

// Reset, then wait for the fabric credits that open the L1
void bring_up(Env& env) {
  env.reset(8);
  env.run(40);
}

// A load that has been filled once, so the next one hits
void warm(Env& env, int thread, uint64_t addr) {
  OpP op = env.do_load(thread, addr);
  EXPECT(env, op->done && op->ld_rsp.status == LD_OK, "warm-up load 0x%llx status %s",
         (unsigned long long)addr, status_name(op->ld_rsp.status));
}

}  // namespace

// =============================================================================
// Hits
// =============================================================================
STV_TEST(hit_load_port0) {
  bring_up(env);
  warm(env, 0, kBase);
  for (int w = 0; w < 8 && !Log::get().stopped(); ++w) {
    OpP op = env.do_load(0, kBase + 8 * w, SIZE_8, 0);
    EXPECT(env, op->ld_rsp.status == LD_OK, "hit returned %s", status_name(op->ld_rsp.status));
    EXPECT(env, op->done_cycle == op->accept_cycle + 3, "hit accepted in %llu returned in %llu (T+3 expected)",
           (unsigned long long)op->accept_cycle, (unsigned long long)op->done_cycle);
  }
}

STV_TEST(hit_load_port1) {
  bring_up(env);
  warm(env, 1, kBase + 0x40);
  for (int w = 0; w < 8 && !Log::get().stopped(); ++w) {
    OpP op = env.do_load(1, kBase + 0x40 + 8 * w, SIZE_8, 1);
    EXPECT(env, op->ld_rsp.status == LD_OK, "hit returned %s", status_name(op->ld_rsp.status));
    EXPECT(env, op->done_cycle == op->accept_cycle + 3, "hit accepted in %llu returned in %llu (T+3 expected)",
           (unsigned long long)op->accept_cycle, (unsigned long long)op->done_cycle);
  }
}

STV_TEST(hit_sizes) {
  bring_up(env);
  warm(env, 0, kBase);
  static const int sizes[] = {SIZE_1, SIZE_2, SIZE_4, SIZE_8};
  for (int s : sizes) {
    for (int off = 0; off < 8; off += size_bytes(s)) {
      OpP op = env.do_load(0, kBase + 0x18 + off, s);
      EXPECT(env, op->ld_rsp.status == LD_OK, "size %d offset %d returned %s", size_bytes(s), off,
             status_name(op->ld_rsp.status));
    }
  }
}

STV_TEST(hit_store) {
  bring_up(env);
  env.do_store(0, kBase + 8, 0x1122334455667788ull);
  env.do_store(0, kBase + 16, 0xa5a5a5a5a5a5a5a5ull, 0x0f);
  env.do_store(1, kBase + 24, 0x0123456789abcdefull, 0xc3);
  OpP a = env.do_load(0, kBase + 8);
  OpP b = env.do_load(0, kBase + 16);
  OpP c = env.do_load(1, kBase + 24);
  OpP d = env.do_load(1, kBase + 20, SIZE_4);
  EXPECT(env, a->ld_rsp.status == LD_OK && b->ld_rsp.status == LD_OK && c->ld_rsp.status == LD_OK &&
              d->ld_rsp.status == LD_OK,
         "loads after stores did not return OK");
  // Back-to-back stores, one per cycle once the line is owned
  uint64_t first = env.cycle();
  for (int i = 0; i < 32; ++i) env.core.store(0, kBase + 8 * (i % 8), 0x1000 + uint64_t(i));
  env.run_until([&] { return env.core.idle(0); }, 2000, "32 stores");
  uint64_t used = env.cycle() - first;
  EXPECT(env, used <= 40, "32 stores to an owned line took %llu cycles", (unsigned long long)used);
  for (int w = 0; w < 8; ++w) env.do_load(0, kBase + 8 * w);
}

STV_TEST(hit_both_ports_same_cycle) {
  bring_up(env);
  warm(env, 0, kBase);
  // Different banks: both hit in T+3
  OpP a = env.core.load(0, kBase + 0x00, SIZE_8, 0);
  OpP b = env.core.load(1, kBase + 0x08, SIZE_8, 1);
  env.wait(a);
  env.wait(b);
  EXPECT(env, a->accept_cycle == b->accept_cycle, "the two loads were not accepted together");
  EXPECT(env, a->ld_rsp.status == LD_OK && b->ld_rsp.status == LD_OK, "statuses %s and %s",
         status_name(a->ld_rsp.status), status_name(b->ld_rsp.status));
  EXPECT(env, a->done_cycle == a->accept_cycle + 3 && b->done_cycle == b->accept_cycle + 3,
         "two-port hit not in T+3 (%llu, %llu)", (unsigned long long)(a->done_cycle - a->accept_cycle),
         (unsigned long long)(b->done_cycle - b->accept_cycle));
}

// =============================================================================
// Bank conflicts
// =============================================================================
STV_TEST(bank_conflict) {
  bring_up(env);
  warm(env, 0, kBase);
  warm(env, 0, kBase + 0x400);  // same bank as kBase, other set
  // Same bank, different words: port 1 gets REPLAY and then succeeds
  OpP a = env.core.load(0, kBase + 0x10, SIZE_8, 0);
  OpP b = env.core.load(1, kBase + 0x410, SIZE_8, 1);
  env.wait(a);
  env.wait(b);
  EXPECT(env, a->ld_rsp.status == LD_OK && a->done_cycle == a->accept_cycle + 3, "port 0 lost a bank conflict");
  EXPECT(env, b->replays >= 1, "port 1 was not replayed on a bank conflict");
  EXPECT(env, b->ld_rsp.status == LD_OK, "replayed load ended %s", status_name(b->ld_rsp.status));
  // Same 8-byte word: no conflict
  OpP c = env.core.load(0, kBase + 0x20, SIZE_4, 0);
  OpP d = env.core.load(1, kBase + 0x24, SIZE_4, 1);
  env.wait(c);
  env.wait(d);
  EXPECT(env, d->replays == 0, "two loads of one word were treated as a bank conflict");
  EXPECT(env, c->done_cycle == c->accept_cycle + 3 && d->done_cycle == d->accept_cycle + 3,
         "same-word loads not in T+3");
}

// =============================================================================
// Misses and fills
// =============================================================================
STV_TEST(miss_fill) {
  bring_up(env);
  std::vector<OpP> ops;
  for (int i = 0; i < 24; ++i) ops.push_back(env.core.load(i & 1, kBase + 0x10000 + 0x40 * uint64_t(i)));
  for (auto& op : ops) env.wait(op, 50000);
  for (auto& op : ops)
    EXPECT(env, op->ld_rsp.status == LD_OK, "miss of 0x%llx ended %s", (unsigned long long)op->ld.addr,
           status_name(op->ld_rsp.status));
  // The same lines hit now
  for (int i = 0; i < 24 && !Log::get().stopped(); ++i) {
    OpP op = env.do_load(0, kBase + 0x10000 + 0x40 * uint64_t(i) + 8);
    EXPECT(env, op->ld_rsp.status == LD_OK && op->done_cycle == op->accept_cycle + 3 && op->replays == 0,
           "refetched line 0x%llx did not hit", (unsigned long long)op->ld.addr);
  }
  EXPECT(env, env.home.stats().l1_reqs[REQ_COMP_ACK] >= 24, "fills were not acknowledged with COMP_ACK");
}

STV_TEST(miss_store_fill) {
  bring_up(env);
  for (int i = 0; i < 8; ++i) env.core.store(0, kBase + 0x20000 + 0x40 * uint64_t(i), 0x5000 + uint64_t(i));
  env.run_until([&] { return env.core.idle(0); }, 20000, "stores to missing lines");
  for (int i = 0; i < 8; ++i) {
    OpP op = env.do_load(1, kBase + 0x20000 + 0x40 * uint64_t(i));
    EXPECT(env, op->ld_rsp.status == LD_OK, "load after store miss ended %s", status_name(op->ld_rsp.status));
  }
}

STV_TEST(eviction_writeback) {
  bring_up(env);
  // Nine dirty lines in one set force a writeback of one of them
  for (int i = 0; i < 12; ++i) env.core.store(0, kBase + 0x2000 * uint64_t(i), 0x7700 + uint64_t(i));
  env.run_until([&] { return env.core.idle(0); }, 40000, "stores to one set");
  for (int i = 0; i < 12; ++i) env.do_load(1, kBase + 0x2000 * uint64_t(i));
  env.wait_idle();
  EXPECT(env, env.home.stats().l1_reqs[REQ_WB_FULL] >= 4, "12 dirty lines in one set gave %llu WB_FULL",
         (unsigned long long)env.home.stats().l1_reqs[REQ_WB_FULL]);
}

// =============================================================================
// Commit and abort
// =============================================================================
STV_TEST(commit_basic) {
  bring_up(env);
  warm(env, 0, kBase);
  OpP b = env.do_tx(0, OP_TXBEGIN);
  OpP l = env.do_load(0, kBase);
  env.do_store(0, kBase + 0x2000, 0xfeedface00000001ull);
  OpP l2 = env.do_load(0, kBase + 0x2000);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, b->tx_rsp.status == TX_OK && b->tx_rsp.depth == 1, "TXBEGIN answered %d depth %d",
         b->tx_rsp.status, b->tx_rsp.depth);
  EXPECT(env, l->ld_rsp.status == LD_OK && l2->ld_rsp.status == LD_OK, "loads in the transaction failed");
  EXPECT(env, e->tx_rsp.status == TX_OK && e->tx_rsp.depth == 0, "TXEND answered status %d depth %d",
         e->tx_rsp.status, e->tx_rsp.depth);
  // The committed value is visible to the sibling
  OpP s = env.do_load(1, kBase + 0x2000);
  EXPECT(env, s->ld_rsp.status == LD_OK, "sibling load after commit ended %s", status_name(s->ld_rsp.status));
}

STV_TEST(abort_explicit) {
  bring_up(env);
  env.do_store(0, kBase + 0x3000, 0x1111);
  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, kBase + 0x3000, 0x2222);
  env.do_store(0, kBase + 0x3040, 0x3333);
  OpP a = env.do_tx(0, OP_TXABORT, false, 0x5a);
  EXPECT(env, a->tx_rsp.status == TX_ABORTED && a->tx_rsp.depth == 0, "TXABORT answered status %d depth %d",
         a->tx_rsp.status, a->tx_rsp.depth);
  EXPECT(env, a->tx_rsp.cause == CAUSE_EXPLICIT && a->tx_rsp.code == 0x5a, "TXABORT cause %s code 0x%x",
         cause_name(a->tx_rsp.cause), a->tx_rsp.code);
  // The pre-transaction image is back, for both threads
  env.do_load(0, kBase + 0x3000);
  env.do_load(1, kBase + 0x3040);
  OpP st = env.do_tx(0, OP_TXSTAT);
  EXPECT(env, st->tx_rsp.cause == CAUSE_EXPLICIT && st->tx_rsp.code == 0x5a && st->tx_rsp.retry == RETRY_NONE,
         "TXSTAT after TXABORT: cause %s code 0x%x retry %d", cause_name(st->tx_rsp.cause), st->tx_rsp.code,
         st->tx_rsp.retry);
}

// Dirty lines are copied clean before their first tracked store, so an abort
// that only invalidates leaves the pre-transaction image, in the cache and on
// the fabric
STV_TEST(abort_restores_image) {
  bring_up(env);
  const int lines = 6;
  for (int i = 0; i < lines; ++i) env.do_store(0, kBase + 0x5000 + 0x40 * uint64_t(i), 0x600 + uint64_t(i));
  env.wait_idle();
  uint64_t copies0 = env.home.stats().l1_reqs[REQ_WB_KEEP_EXCL];
  env.do_tx(0, OP_TXBEGIN);
  for (int i = 0; i < lines; ++i) env.do_store(0, kBase + 0x5000 + 0x40 * uint64_t(i), 0x9900 + uint64_t(i));
  env.do_tx(0, OP_TXABORT, false, 1);
  // The copy requests of the last stores, at most two, can still wait when the
  // abort cancels them, and their lines then stay dirty with the committed data
  env.wait_idle();
  uint64_t copies = env.home.stats().l1_reqs[REQ_WB_KEEP_EXCL] - copies0;
  EXPECT(env, copies + 2 >= uint64_t(lines) && copies <= uint64_t(lines),
         "%llu clean copies for %d dirty lines written in a transaction", (unsigned long long)copies, lines);
  for (int i = 0; i < lines; ++i) env.do_load(1, kBase + 0x5000 + 0x40 * uint64_t(i));
  // Pull half of the lines out through snoops: their data must be the old image
  for (int i = 0; i < lines; i += 2) env.home.send_snoop_to_l1(SNP_INV, line_of(kBase + 0x5000 + 0x40 * uint64_t(i)), env.cycle());
  env.wait_idle();
  for (int i = 0; i < lines; ++i) env.do_load(0, kBase + 0x5000 + 0x40 * uint64_t(i));
}

// A load that overlaps a parked store of its own thread returns LD_REPLAY
// until the store is performed
STV_TEST(load_after_parked_store) {
  bring_up(env);
  OpP st = env.core.store(0, kBase + 0x7000, 0x7777);
  OpP ld = env.core.load(0, kBase + 0x7000);
  env.wait(ld);
  EXPECT(env, ld->ld_rsp.status == LD_OK, "load after a parked store ended %s", status_name(ld->ld_rsp.status));
  EXPECT(env, ld->replays >= 1, "a load overlapping a store parked on its miss returned without LD_REPLAY");
  EXPECT(env, env.home.stats().l1_reqs[REQ_RD_UNIQUE] + env.home.stats().l1_reqs[REQ_RD_SHARED] >= 1 &&
              ld->done_cycle > ld->first_accept + 20,
         "the load returned %llu cycles after acceptance, before any fill could arrive",
         (unsigned long long)(ld->done_cycle - ld->first_accept));
}
