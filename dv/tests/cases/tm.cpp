// =============================================================================
// tm.cpp : nesting, suspend, doom, conflicts, evictions and escalation
// =============================================================================
#include <vector>

#include "env.h"
#include "regs.h"

using namespace stv;

namespace {

constexpr uint64_t kBase = 0x80001000ull;
constexpr uint64_t kSetStride = uint64_t(kSets) * kLineBytes;  // next line of one set
constexpr uint64_t kAbortLatency = 12;  // snoop accept to abort_valid_o, measured target

void bring_up(Env& env) {
  env.reset(8);
  env.run(40);
}

bool wait_doomed(Env& env, int t, uint64_t limit = 400) {
  return env.run_until([&] { return env.ref.thread(t).doomed; }, limit, "an abort note");
}

OpP close_tx(Env& env, int t) {
  OpP last;
  while (env.ref.thread(t).depth > 0 && !Log::get().stopped()) last = env.do_tx(t, OP_TXEND);
  return last;
}

}  // namespace

// =============================================================================
// Nesting
// =============================================================================
STV_TEST(nest_depth_15) {
  bring_up(env);
  for (int d = 1; d <= kMaxDepth; ++d) {
    OpP b = env.do_tx(0, OP_TXBEGIN);
    EXPECT(env, b->tx_rsp.status == TX_OK && b->tx_rsp.depth == d, "TXBEGIN %d answered status %d depth %d", d,
           b->tx_rsp.status, b->tx_rsp.depth);
  }
  env.do_store(0, kBase, 0xabcdef0100000000ull);
  for (int d = kMaxDepth - 1; d >= 0; --d) {
    OpP e = env.do_tx(0, OP_TXEND);
    EXPECT(env, e->tx_rsp.status == TX_OK && e->tx_rsp.depth == d, "TXEND to depth %d answered status %d depth %d",
           d, e->tx_rsp.status, e->tx_rsp.depth);
  }
  env.do_load(1, kBase);
}

STV_TEST(nest_overflow) {
  bring_up(env);
  for (int d = 1; d <= kMaxDepth; ++d) env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, kBase + 0x80, 0x77);
  OpP b = env.do_tx(0, OP_TXBEGIN);
  EXPECT(env, b->tx_rsp.status == TX_ABORTED && b->tx_rsp.cause == CAUSE_NEST_OVERFLOW,
         "16th TXBEGIN answered status %d cause %s", b->tx_rsp.status, cause_name(b->tx_rsp.cause));
  close_tx(env, 0);
  env.do_load(0, kBase + 0x80);
}

STV_TEST(nest_overflow_suspended) {
  bring_up(env);
  for (int d = 1; d <= kMaxDepth; ++d) env.do_tx(0, OP_TXBEGIN);
  env.do_tx(0, OP_TXSUSPEND);
  OpP b = env.do_tx(0, OP_TXBEGIN);
  EXPECT(env, b->tx_rsp.status == TX_ABORTED && b->tx_rsp.cause == CAUSE_NEST_OVERFLOW,
         "TXBEGIN at depth 15 while suspended answered status %d cause %s", b->tx_rsp.status,
         cause_name(b->tx_rsp.cause));
  env.do_tx(0, OP_TXRESUME);
  close_tx(env, 0);
}

// =============================================================================
// Suspend and resume
// =============================================================================
STV_TEST(suspend_resume) {
  bring_up(env);
  env.do_load(0, kBase);
  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, kBase + 0x40, 0x1111);
  env.do_tx(0, OP_TXSUSPEND);
  // Untracked: a store to another line is performed at once
  env.do_store(0, kBase + 0x1000, 0x2222);
  OpP own = env.do_load(0, kBase + 0x40);  // own speculative data, untracked
  env.do_tx(0, OP_TXRESUME);
  // The sibling reads the untracked store but never the speculative one
  OpP sib = env.do_load(1, kBase + 0x1000);
  EXPECT(env, own->ld_rsp.status == LD_OK && sib->ld_rsp.status == LD_OK, "loads across suspend failed");
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_OK, "TXEND after suspend and resume returned %d", e->tx_rsp.status);
}

// =============================================================================
// Requirement example
// =============================================================================
STV_TEST(requirement_example) {
  bring_up(env);
  OpP b = env.do_tx(0, OP_TXBEGIN, false);
  EXPECT(env, b->tx_rsp.depth == 1, "TXBEGIN depth %d", b->tx_rsp.depth);
  OpP l = env.do_load(0, 0x80001040ull, SIZE_8);
  env.do_store(0, 0x80002000ull, 0x0102030405060708ull, 0xff);
  env.home.send_snoop_to_l1(SNP_INV, line_of(0x80001040ull), env.cycle());
  wait_doomed(env, 0);
  OpP s = env.do_tx(0, OP_TXSTAT);
  EXPECT(env, s->tx_rsp.cause == CAUSE_CONFLICT_EXT, "TXSTAT cause %s", cause_name(s->tx_rsp.cause));
  EXPECT(env, s->tx_rsp.conflict_valid && s->tx_rsp.conflict_addr == 0x80001040ull,
         "TXSTAT conflict address 0x%llx valid %d", (unsigned long long)s->tx_rsp.conflict_addr,
         s->tx_rsp.conflict_valid);
  EXPECT(env, s->tx_rsp.retry == RETRY_NOW, "TXSTAT retry %d", s->tx_rsp.retry);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED, "TXEND after the conflict returned %d", e->tx_rsp.status);
  // The transactional store never left the cache
  env.do_load(1, 0x80002000ull);
  (void)l;
}

// =============================================================================
// Doomed loads and stores
// =============================================================================
STV_TEST(doomed_access) {
  bring_up(env);
  env.do_load(0, kBase + 0x100);
  env.do_tx(0, OP_TXBEGIN);
  env.do_load(0, kBase);
  env.home.send_snoop_to_l1(SNP_INV, line_of(kBase), env.cycle());
  wait_doomed(env, 0);
  OpP l = env.do_load(0, kBase + 0x100);
  EXPECT(env, l->ld_rsp.status == LD_ABORTED, "tracked load of a doomed transaction returned %s",
         status_name(l->ld_rsp.status));
  env.do_store(0, kBase + 0x100, 0xdeadbeefull);
  env.do_tx(0, OP_TXSUSPEND);
  OpP u = env.do_load(0, kBase + 0x100);
  EXPECT(env, u->ld_rsp.status == LD_OK, "untracked load of a doomed thread returned %s",
         status_name(u->ld_rsp.status));
  env.do_tx(0, OP_TXRESUME);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED, "TXEND of a doomed transaction returned %d", e->tx_rsp.status);
  env.do_load(1, kBase + 0x100);
}

STV_TEST(txstat_fields) {
  bring_up(env);
  OpP s0 = env.do_tx(1, OP_TXSTAT);
  EXPECT(env, s0->tx_rsp.status == TX_OK && s0->tx_rsp.depth == 0 && s0->tx_rsp.cause == CAUSE_NONE,
         "TXSTAT after reset: status %d depth %d cause %s", s0->tx_rsp.status, s0->tx_rsp.depth,
         cause_name(s0->tx_rsp.cause));
  env.do_tx(1, OP_TXBEGIN);
  env.do_tx(1, OP_TXBEGIN);
  OpP s1 = env.do_tx(1, OP_TXSTAT);
  EXPECT(env, s1->tx_rsp.depth == 2 && s1->tx_rsp.status == TX_OK, "TXSTAT at depth 2: depth %d status %d",
         s1->tx_rsp.depth, s1->tx_rsp.status);
  env.do_tx(1, OP_TXABORT, false, 0xc3);
  OpP s2 = env.do_tx(1, OP_TXSTAT);
  EXPECT(env, s2->tx_rsp.cause == CAUSE_EXPLICIT && s2->tx_rsp.code == 0xc3 && s2->tx_rsp.depth == 0,
         "TXSTAT after TXABORT: cause %s code 0x%x depth %d", cause_name(s2->tx_rsp.cause), s2->tx_rsp.code,
         s2->tx_rsp.depth);
  // The other thread's record is its own
  OpP s3 = env.do_tx(0, OP_TXSTAT);
  EXPECT(env, s3->tx_rsp.cause == CAUSE_NONE, "thread 0 sees thread 1's abort cause %s", cause_name(s3->tx_rsp.cause));
}

// =============================================================================
// Sibling and self conflicts
// =============================================================================
STV_TEST(sibling_store_hits_read_set) {
  bring_up(env);
  env.do_load(0, kBase);
  env.do_tx(0, OP_TXBEGIN);
  env.do_load(0, kBase);
  env.do_store(1, kBase + 8, 0x4242);
  wait_doomed(env, 0);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CONFLICT_SIB,
         "sibling store to the read set: TXEND %d cause %s", e->tx_rsp.status, cause_name(e->tx_rsp.cause));
}

STV_TEST(sibling_load_hits_write_set) {
  bring_up(env);
  env.do_store(0, kBase, 0x1);
  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, kBase, 0x5151);
  // A TX operation waits until the earlier store is performed (a parked store
  // is invisible to the sibling)
  env.do_tx(0, OP_TXSTAT);
  OpP l = env.do_load(1, kBase);
  EXPECT(env, l->ld_rsp.status == LD_OK, "sibling load ended %s", status_name(l->ld_rsp.status));
  EXPECT(env, l->replays >= 1, "a sibling load that aborts the writer was not replayed");
  wait_doomed(env, 0);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CONFLICT_SIB,
         "sibling load of the write set: TXEND %d cause %s", e->tx_rsp.status, cause_name(e->tx_rsp.cause));
}

STV_TEST(sibling_read_read_no_conflict) {
  bring_up(env);
  env.do_load(0, kBase);
  env.do_tx(0, OP_TXBEGIN);
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(0, kBase);
  env.do_load(1, kBase);
  OpP e0 = env.do_tx(0, OP_TXEND);
  OpP e1 = env.do_tx(1, OP_TXEND);
  EXPECT(env, e0->tx_rsp.status == TX_OK && e1->tx_rsp.status == TX_OK, "two readers of one line aborted");
}

// Both threads meet on one line in the same cycle and in adjacent cycles. At
// most one can win, and the serial replay decides whether the outcome is legal.
STV_TEST(sibling_same_cycle) {
  bring_up(env);
  for (int skew = -2; skew <= 2 && !Log::get().stopped(); ++skew) {
    uint64_t a = kBase + 0x4000 + uint64_t(skew + 2) * 0x40;
    env.do_store(0, a, 0x10 + uint64_t(skew + 2));
    env.do_load(1, a);
    env.do_tx(0, OP_TXBEGIN);
    env.do_tx(1, OP_TXBEGIN);
    uint64_t when = env.cycle() + 4;
    OpP ld = env.core.load(0, a, SIZE_8, 0);
    OpP st = env.core.store(1, a, 0x900 + uint64_t(skew + 2));
    ld->not_before = when + uint64_t(skew < 0 ? -skew : 0);
    st->not_before = when + uint64_t(skew > 0 ? skew : 0);
    env.wait(ld);
    env.wait(st);
    env.run(20);
    OpP e1 = close_tx(env, 1);
    OpP l2 = env.do_load(0, a + 8);
    OpP e0 = close_tx(env, 0);
    if (e0 && e1)
      EXPECT(env, e0->tx_rsp.status == TX_ABORTED || e1->tx_rsp.status == TX_ABORTED || skew != 0,
             "skew %d: both transactions committed", skew);
    (void)l2;
  }
}

STV_TEST(self_conflict) {
  bring_up(env);
  env.do_load(0, kBase);
  env.do_tx(0, OP_TXBEGIN);
  env.do_load(0, kBase);
  env.do_tx(0, OP_TXSUSPEND);
  env.do_store(0, kBase + 16, 0x5e1f);
  env.do_tx(0, OP_TXRESUME);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CONFLICT_SELF,
         "own untracked store to the read set: TXEND %d cause %s", e->tx_rsp.status, cause_name(e->tx_rsp.cause));
  OpP l = env.do_load(1, kBase + 16);
  EXPECT(env, l->ld_rsp.status == LD_OK, "the untracked store was lost");
}

STV_TEST(own_untracked_load_sees_speculative) {
  bring_up(env);
  env.do_store(0, kBase, 0x1);
  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, kBase, 0x5eedull);
  env.do_tx(0, OP_TXSUSPEND);
  OpP l = env.do_load(0, kBase);
  env.do_tx(0, OP_TXRESUME);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, l->ld_rsp.status == LD_OK && e->tx_rsp.status == TX_OK,
         "own untracked load of the write set: load %s, TXEND %d", status_name(l->ld_rsp.status), e->tx_rsp.status);
}

// =============================================================================
// Snoops that meet the transaction
// =============================================================================
STV_TEST(snoop_shared_read_set) {
  bring_up(env);
  env.do_tx(0, OP_TXBEGIN);
  env.do_load(0, kBase);
  env.home.send_snoop_to_l1(SNP_SHARED, line_of(kBase), env.cycle());
  env.run(200);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_OK, "SNP_SHARED on the read set aborted the transaction");
}

STV_TEST(snoop_shared_write_set) {
  bring_up(env);
  env.do_store(0, kBase, 0x1);
  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, kBase, 0x77aa);
  env.do_tx(0, OP_TXSTAT);
  env.home.send_snoop_to_l1(SNP_SHARED, line_of(kBase), env.cycle());
  wait_doomed(env, 0);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CONFLICT_EXT,
         "SNP_SHARED on the write set: TXEND %d cause %s", e->tx_rsp.status, cause_name(e->tx_rsp.cause));
}

STV_TEST(snoop_inv_write_set) {
  bring_up(env);
  env.do_store(0, kBase, 0x1);
  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, kBase, 0x88bb);
  env.do_tx(0, OP_TXSTAT);
  env.home.send_snoop_to_l1(SNP_INV, line_of(kBase), env.cycle());
  wait_doomed(env, 0);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CONFLICT_EXT,
         "SNP_INV on the write set: TXEND %d cause %s", e->tx_rsp.status, cause_name(e->tx_rsp.cause));
  env.do_load(0, kBase);
}

// =============================================================================
// Evictions
// =============================================================================
STV_TEST(evict_read_set_signature) {
  bring_up(env);
  env.do_tx(0, OP_TXBEGIN);
  for (int i = 0; i < kWays + 4; ++i) env.do_load(0, kBase + kSetStride * uint64_t(i));
  // Every read line gets a snoop; one that left the L1 must hit the signature
  for (int i = 0; i < kWays + 4; ++i) env.home.send_snoop_to_l1(SNP_INV, line_of(kBase + kSetStride * uint64_t(i)), env.cycle());
  wait_doomed(env, 0, 2000);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CONFLICT_EXT,
         "read set evicted then snooped: TXEND %d cause %s", e->tx_rsp.status, cause_name(e->tx_rsp.cause));
}

STV_TEST(evict_read_set_snoop_evicted_line) {
  bring_up(env);
  env.do_tx(0, OP_TXBEGIN);
  for (int i = 0; i < 3 * kWays; ++i) env.do_load(0, kBase + kSetStride * uint64_t(i));
  // The first line read has surely left the set: snoop only that one
  env.home.send_snoop_to_l1(SNP_INV, line_of(kBase), env.cycle());
  env.run(400);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CONFLICT_EXT,
         "snoop of an evicted read line missed the signature: TXEND %d cause %s", e->tx_rsp.status,
         cause_name(e->tx_rsp.cause));
  uint32_t hits = 0;
  env.apb_read(reg::kCntSigHit0, &hits);
  EXPECT(env, hits == 1, "CNT_SIG_HIT0 reads %u after one abort found only in the signature", hits);
}

STV_TEST(evict_write_set_victim_buffer) {
  bring_up(env);
  env.do_tx(0, OP_TXBEGIN);
  for (int i = 0; i < kWays + 8; ++i) env.do_store(0, kBase + kSetStride * uint64_t(i), 0xb000 + uint64_t(i));
  for (int i = 0; i < kWays + 8; ++i) env.do_load(0, kBase + kSetStride * uint64_t(i));
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_OK, "16 written lines in one set did not commit: %d cause %s",
         e->tx_rsp.status, cause_name(e->tx_rsp.cause));
  for (int i = 0; i < kWays + 8; ++i) env.do_load(1, kBase + kSetStride * uint64_t(i));
}

STV_TEST(evict_write_set_capacity) {
  bring_up(env);
  env.do_tx(0, OP_TXBEGIN);
  int lines = kWays + kVictimEntries + 2;
  for (int i = 0; i < lines && !env.ref.thread(0).doomed && !Log::get().stopped(); ++i)
    env.do_store(0, kBase + kSetStride * uint64_t(i), 0xc000 + uint64_t(i));
  wait_doomed(env, 0, 2000);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CAPACITY,
         "%d written lines in one set: TXEND %d cause %s", lines, e->tx_rsp.status, cause_name(e->tx_rsp.cause));
  for (int i = 0; i < 4; ++i) env.do_load(1, kBase + kSetStride * uint64_t(i));
}

STV_TEST(constrained_33rd_line) {
  bring_up(env);
  env.do_tx(0, OP_TXBEGIN, true);
  for (int i = 0; i < kConstrainedLines; ++i) env.do_load(0, kBase + 0x40 * uint64_t(i));
  EXPECT(env, !env.ref.thread(0).doomed, "a constrained transaction aborted within 32 lines");
  env.do_load(0, kBase + 0x40 * uint64_t(kConstrainedLines));
  wait_doomed(env, 0);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CAPACITY,
         "33rd line of a constrained transaction: TXEND %d cause %s", e->tx_rsp.status, cause_name(e->tx_rsp.cause));
  EXPECT(env, e->tx_rsp.retry == RETRY_NONE, "CAPACITY retry hint %d", e->tx_rsp.retry);
}

STV_TEST(constrained_32_lines_commit) {
  bring_up(env);
  env.do_tx(0, OP_TXBEGIN, true);
  for (int i = 0; i < kConstrainedLines; ++i) {
    if (i & 1)
      env.do_store(0, kBase + 0x40 * uint64_t(i), 0xd000 + uint64_t(i));
    else
      env.do_load(0, kBase + 0x40 * uint64_t(i));
  }
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_OK, "constrained transaction of 32 lines: TXEND %d cause %s", e->tx_rsp.status,
         cause_name(e->tx_rsp.cause));
}

// =============================================================================
// Escalation
// =============================================================================
STV_TEST(escalation_token) {
  bring_up(env);
  uint64_t a = kBase + 0x6000;
  for (int attempt = 0; attempt < kEscalateAborts && !Log::get().stopped(); ++attempt) {
    env.do_tx(0, OP_TXBEGIN, true);
    env.do_load(0, a);
    env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
    wait_doomed(env, 0);
    OpP e = env.do_tx(0, OP_TXEND);
    int want = attempt + 1 >= kEscalateAborts ? RETRY_TOKEN : RETRY_NOW;
    EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.retry == want, "abort %d: status %d retry %d",
           attempt + 1, e->tx_rsp.status, e->tx_rsp.retry);
  }
  uint64_t acq_before = env.home.stats().l1_reqs[REQ_TOKEN_ACQ];
  OpP b = env.do_tx(0, OP_TXBEGIN, true);
  EXPECT(env, env.home.stats().l1_reqs[REQ_TOKEN_ACQ] == acq_before + 1, "fifth constrained TXBEGIN sent no TOKEN_ACQ");
  EXPECT(env, env.home.token_holder() == kL1, "the L1 does not hold the token");
  env.do_load(0, a);
  // Conflicting snoops now get RETRY, and the transaction survives them
  uint64_t retries = env.home.stats().srsp[SRSP_RETRY];
  env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
  env.run(300);
  EXPECT(env, env.home.stats().srsp[SRSP_RETRY] > retries, "a snoop to the escalated read set was not answered RETRY");
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_OK, "escalated transaction did not commit: cause %s", cause_name(e->tx_rsp.cause));
  env.run(200);
  EXPECT(env, env.home.stats().l1_reqs[REQ_TOKEN_REL] >= 1, "the token was not released");
  EXPECT(env, env.home.token_holder() != kL1, "the L1 still holds the token after commit");
  uint32_t tokens = 0, sent = 0;
  env.apb_read(reg::kCntTokenAcq, &tokens);
  env.apb_read(reg::kCntRetrySent, &sent);
  EXPECT(env, tokens == 1, "CNT_TOKEN_ACQ reads %u after one token grant", tokens);
  EXPECT(env, sent == env.home.stats().srsp[SRSP_RETRY], "CNT_RETRY_SENT reads %u, %llu SRSP_RETRY were seen", sent,
         (unsigned long long)env.home.stats().srsp[SRSP_RETRY]);
}

namespace {

const char* srsp_name(int op) {
  static const char* const names[] = {"SRSP_ACK", "SRSP_ACK_DATA", "SRSP_RETRY"};
  return op >= 0 && op < 3 ? names[op] : "no answer";
}

// Snoop arrivals and answers at the fabric port, and abort notes of thread 0
struct SnoopEdgeLog {
  struct Snoop {
    uint64_t arrived = 0;
    uint64_t line = 0;
    int id = -1;
    int answer = -1;
    uint64_t answered = 0;
  };

  void sample(const Env& env, uint64_t cycle) {
    if (env.in_.snp_valid) {
      Snoop s;
      s.arrived = cycle;
      s.line = env.in_.snp.line;
      s.id = env.in_.snp.id;
      snoops.push_back(s);
    }
    if (env.out_.srsp_valid)
      for (auto it = snoops.rbegin(); it != snoops.rend(); ++it)
        if (it->id == env.out_.srsp.id && it->answer < 0) {
          it->answer = env.out_.srsp.op;
          it->answered = cycle;
          break;
        }
    if (env.out_.abort_valid[0]) notes.push_back(cycle);
  }

  // Index of the first snoop of the line from a cycle on, -1 if none
  int first(uint64_t line, uint64_t from) const {
    for (size_t i = 0; i < snoops.size(); ++i)
      if (snoops[i].line == line && snoops[i].arrived >= from) return int(i);
    return -1;
  }

  std::vector<Snoop> snoops;
  std::vector<uint64_t> notes;
};

}  // namespace

// The window opens at the conflict decision of the first snoop B and closes
// 2,048 cycles later. Each round runs one escalated transaction that has read
// lines B and C, sends B and then sends C to arrive k cycles after B, for k
// from 2,042 to 2,053. Both snoops find an empty queue and a clean line with
// R set, so their decisions follow their arrivals by the same number of
// cycles, and the window closes between k = 2,047 (last arrival inside) and
// k = 2,048 (first arrival outside).
//
// C inside is answered RETRY and changes nothing, although its answer leaves
// after the close. Both requesters ask again after each RETRY, and the first
// snoop after the close aborts the holder (CONFLICT_EXT with its address).
// C outside is answered without RETRY and aborts the holder itself. No snoop
// that arrives 2,048 cycles or more after B is answered RETRY. The directed
// requester asks again 64 cycles after each RETRY, so a round whose C meets
// another snoop within 8 cycles proves nothing and is not counted, and both
// edge rounds must be counted.
STV_TEST(escalation_retry_window) {
  bring_up(env);
  const uint64_t a = kBase + 0x7000;
  for (int attempt = 0; attempt < kEscalateAborts && !Log::get().stopped(); ++attempt) {
    env.do_tx(0, OP_TXBEGIN, true);
    env.do_load(0, a);
    env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
    wait_doomed(env, 0);
    env.do_tx(0, OP_TXEND);
  }

  SnoopEdgeLog log;
  env.per_cycle = [&](uint64_t c) { log.sample(env, c); };
  constexpr int kFirst = kRetryWindow - 6;
  constexpr int kLast = kRetryWindow + 5;
  char seen[kLast - kFirst + 2] = {0};
  int reached_inside = 0;
  int reached_outside = 0;
  int64_t retry_after_close = -1;

  for (int k = kFirst; k <= kLast && !Log::get().stopped(); ++k) {
    const int round = k - kFirst;
    const uint64_t b = kBase + 0x20000 + 0x100 * uint64_t(round);
    const uint64_t c = b + kLineBytes;
    seen[round] = '-';

    OpP begin = env.do_tx(0, OP_TXBEGIN, true);
    EXPECT(env, begin->tx_rsp.status == TX_OK && env.ref.thread(0).escalated,
           "k = %d: the constrained TXBEGIN returned %s and did not escalate", k, status_name(begin->tx_rsp.status));
    env.do_load(0, b);
    env.do_load(0, c);
    env.wait_idle();
    if (Log::get().stopped()) break;

    // B opens the window
    const size_t notes_before = log.notes.size();
    const uint64_t from = env.cycle();
    env.home.send_snoop_to_l1(SNP_INV, line_of(b), env.cycle());
    env.run_until([&] { return log.first(line_of(b), from) >= 0; }, 200, "the snoop of B");
    const int opened = log.first(line_of(b), from);
    if (opened < 0) break;
    const uint64_t open_arrival = log.snoops[size_t(opened)].arrived;

    // C at k cycles after B
    const uint64_t target = open_arrival + uint64_t(k);
    if (env.cycle() < target) env.run(target - env.cycle());
    env.home.send_snoop_to_l1(SNP_INV, line_of(c), env.cycle());
    env.run_until([&] {
      const int i = log.first(line_of(c), from);
      return i >= 0 && log.snoops[size_t(i)].answer >= 0;
    }, 400, "the answer to the snoop of C");
    const int closing = log.first(line_of(c), from);
    if (closing < 0 || log.snoops[size_t(closing)].answer < 0) break;
    const SnoopEdgeLog::Snoop probe = log.snoops[size_t(closing)];

    env.run_until([&] { return env.ref.thread(0).doomed; }, 1000, "the abort of the holder after the window");
    OpP end = env.do_tx(0, OP_TXEND);
    env.wait_idle();

    // C counts only when it arrived on time with no other snoop near it and
    // the holder still alive
    uint64_t first_note = 0;
    for (size_t i = notes_before; i < log.notes.size(); ++i)
      if (!first_note) first_note = log.notes[i];
    bool alone = probe.arrived == target && (first_note == 0 || first_note > target);
    for (size_t i = size_t(opened) + 1; i < log.snoops.size(); ++i)
      if (int(i) != closing && log.snoops[i].arrived + 8 >= target && log.snoops[i].arrived <= target + 8)
        alone = false;

    // The abort that C caused, if any, came before the next snoop of C, and
    // the first snoop after the close comes from either requester
    uint64_t next_c = ~uint64_t(0);
    int after_close = -1;
    for (size_t i = size_t(opened) + 1; i < log.snoops.size(); ++i) {
      if (int(i) != closing && log.snoops[i].line == line_of(c) && next_c == ~uint64_t(0))
        next_c = log.snoops[i].arrived;
      if (int(i) != closing && after_close < 0 && log.snoops[i].arrived >= open_arrival + kRetryWindow)
        after_close = int(i);
    }
    const bool retried = probe.answer == SRSP_RETRY;
    const bool c_aborted = end->tx_rsp.conflict_valid && end->tx_rsp.conflict_addr == c && first_note &&
                           first_note < next_c;
    seen[round] = !alone ? '?' : (retried ? (c_aborted ? 'B' : 'R') : (c_aborted ? 'A' : '-'));

    EXPECT(env, log.snoops[size_t(opened)].answer == SRSP_RETRY,
           "k = %d: the snoop that opens the window was answered %s, RETRY expected", k,
           srsp_name(log.snoops[size_t(opened)].answer));
    EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.cause == CAUSE_CONFLICT_EXT,
           "k = %d: after the window the TXEND returned %s cause %s, ABORTED with CONFLICT_EXT expected", k,
           status_name(end->tx_rsp.status), cause_name(end->tx_rsp.cause));
    for (size_t i = size_t(opened) + 1; i < log.snoops.size(); ++i)
      EXPECT(env, int(i) == closing || log.snoops[i].arrived < open_arrival + kRetryWindow ||
                      log.snoops[i].answer != SRSP_RETRY,
             "k = %d: a snoop that arrived %llu cycles after B was answered RETRY", k,
             (unsigned long long)(log.snoops[i].arrived - open_arrival));
    if (!alone) continue;

    EXPECT(env, !(retried && c_aborted),
           "k = %d: C was answered RETRY %llu cycles after B arrived, and it also aborted the holder (note %llu "
           "cycles after B, conflict address C)",
           k, (unsigned long long)(probe.answered - open_arrival), (unsigned long long)(first_note - open_arrival));
    if (k < kRetryWindow) {
      ++reached_inside;
      EXPECT(env, retried, "k = %d: C arrived inside the window and was answered %s, RETRY expected", k,
             srsp_name(probe.answer));
      if (k == kRetryWindow - 1 && retried)
        retry_after_close = int64_t(probe.answered) - int64_t(open_arrival) - kRetryWindow;

      // The requesters ask again after the close and win
      const SnoopEdgeLog::Snoop* next = after_close >= 0 ? &log.snoops[size_t(after_close)] : nullptr;
      EXPECT(env, next && end->tx_rsp.conflict_valid && end->tx_rsp.conflict_addr == next->line << kOffsetBits &&
                      first_note > next->arrived && first_note <= next->arrived + kAbortLatency,
             "k = %d: the holder was not aborted by the first snoop after the window (note %lld cycles after it, "
             "conflict address 0x%llx)",
             k, next ? (long long)first_note - (long long)next->arrived : -1LL,
             (unsigned long long)end->tx_rsp.conflict_addr);
    } else {
      ++reached_outside;
      EXPECT(env, !retried && c_aborted,
             "k = %d: C arrived outside the window, was answered %s and %s the holder, an answer without RETRY "
             "and an abort expected",
             k, srsp_name(probe.answer), c_aborted ? "aborted" : "did not abort");
    }
  }
  env.per_cycle = nullptr;

  printf("escalation_retry_window: C from %d to %d cycles after B: %s (R RETRY, A aborted the holder, B both, - "
         "neither, ? not alone)\n",
         kFirst, kLast, seen);
  printf("escalation_retry_window: C at %d was answered RETRY %lld cycles after the window closed\n",
         kRetryWindow - 1, (long long)retry_after_close);
  EXPECT(env, seen[kRetryWindow - 1 - kFirst] == 'R' || seen[kRetryWindow - 1 - kFirst] == 'A',
         "the last arrival inside the window (k = %d) was not reached alone", kRetryWindow - 1);
  EXPECT(env, seen[kRetryWindow - kFirst] == 'R' || seen[kRetryWindow - kFirst] == 'A',
         "the first arrival outside the window (k = %d) was not reached alone", kRetryWindow);
  EXPECT(env, reached_inside > 0 && reached_outside > 0, "%d rounds inside and %d outside were reached alone",
         reached_inside, reached_outside);
}

STV_TEST(escalation_sibling_held) {
  bring_up(env);
  uint64_t a = kBase + 0x7400;
  for (int attempt = 0; attempt < kEscalateAborts && !Log::get().stopped(); ++attempt) {
    env.do_tx(0, OP_TXBEGIN, true);
    env.do_load(0, a);
    env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
    wait_doomed(env, 0);
    env.do_tx(0, OP_TXEND);
  }
  env.do_tx(0, OP_TXBEGIN, true);
  env.do_load(0, a);
  // A sibling store to the escalated read set is held, not a conflict
  OpP st = env.core.store(1, a, 0x51b);
  env.run(200);
  EXPECT(env, !env.ref.thread(0).doomed, "a sibling store aborted the escalated transaction");
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_OK, "escalated transaction with a held sibling store: TXEND %d", e->tx_rsp.status);
  env.wait(st);
  env.do_load(0, a);
}

// The held sibling store opens the window, and when the window closes it is
// replayed and aborts the escalated holder (CONFLICT_SIB)
STV_TEST(escalation_sibling_after_window) {
  bring_up(env);
  uint64_t a = kBase + 0x7800;
  for (int attempt = 0; attempt < kEscalateAborts && !Log::get().stopped(); ++attempt) {
    env.do_tx(0, OP_TXBEGIN, true);
    env.do_load(0, a);
    env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
    wait_doomed(env, 0);
    env.do_tx(0, OP_TXEND);
  }
  env.do_tx(0, OP_TXBEGIN, true);
  EXPECT(env, env.ref.thread(0).escalated, "the fifth constrained TXBEGIN did not escalate");
  env.do_load(0, a);
  OpP st = env.core.store(1, a, 0x52b);
  env.wait(st);
  uint64_t held = env.cycle();
  env.run_until([&] { return env.ref.thread(0).doomed; }, uint64_t(kRetryWindow) + 2000,
                "the replayed sibling store to abort the holder");
  uint64_t span = env.cycle() - held;
  EXPECT(env, span + 16 >= uint64_t(kRetryWindow), "the holder aborted %llu cycles after the sibling store",
         (unsigned long long)span);
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CONFLICT_SIB &&
                  e->tx_rsp.conflict_valid && e->tx_rsp.conflict_addr == a,
         "after the window: TXEND %d cause %s address 0x%llx", e->tx_rsp.status, cause_name(e->tx_rsp.cause),
         (unsigned long long)e->tx_rsp.conflict_addr);
  // The store may still wait for an upgrade: thread 1's TXSTAT follows it
  env.do_tx(1, OP_TXSTAT);
  OpP l = env.do_load(0, a);
  EXPECT(env, l->ld_rsp.status == LD_OK && l->ld_rsp.data == 0x52b, "load after the abort returned %s 0x%llx",
         status_name(l->ld_rsp.status), (unsigned long long)l->ld_rsp.data);
}

// After a nesting overflow while suspended the thread is still suspended
// and doomed at depth 15, and its untracked accesses are performed
STV_TEST(nest_overflow_suspended_untracked) {
  bring_up(env);
  env.do_store(0, kBase + 0xC0, 0x10);
  for (int d = 1; d <= kMaxDepth; ++d) env.do_tx(0, OP_TXBEGIN);
  env.do_load(0, kBase + 0xC0);
  env.do_tx(0, OP_TXSUSPEND);
  OpP b = env.do_tx(0, OP_TXBEGIN);
  EXPECT(env, b->tx_rsp.status == TX_ABORTED && b->tx_rsp.cause == CAUSE_NEST_OVERFLOW && b->tx_rsp.depth == kMaxDepth,
         "TXBEGIN at depth 15 while suspended answered status %d cause %s depth %d", b->tx_rsp.status,
         cause_name(b->tx_rsp.cause), b->tx_rsp.depth);
  env.do_store(0, kBase + 0x100, 0x20);
  OpP l = env.do_load(0, kBase + 0x100);
  OpP sib = env.do_load(1, kBase + 0x100);
  EXPECT(env, l->ld_rsp.status == LD_OK && sib->ld_rsp.status == LD_OK && sib->ld_rsp.data == 0x20,
         "untracked accesses after the overflow: own load %s, sibling load %s 0x%llx", status_name(l->ld_rsp.status),
         status_name(sib->ld_rsp.status), (unsigned long long)sib->ld_rsp.data);
  OpP s = env.do_tx(0, OP_TXSTAT);
  EXPECT(env, s->tx_rsp.status == TX_ABORTED && s->tx_rsp.depth == kMaxDepth, "TXSTAT after the overflow: status %d depth %d",
         s->tx_rsp.status, s->tx_rsp.depth);
  env.do_tx(0, OP_TXRESUME);
  OpP tracked = env.do_load(0, kBase + 0xC0);
  EXPECT(env, tracked->ld_rsp.status == LD_ABORTED, "tracked load after the resume returned %s",
         status_name(tracked->ld_rsp.status));
  env.do_tx(0, OP_TXABORT);
}
