// =============================================================================
// extra.cpp : directed ECC, tag, victim buffer and id reuse tests
// =============================================================================
#include <algorithm>
#include <vector>

#include "case_tools.h"
#include "env.h"
#include "inject.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80060000ull;
constexpr uint64_t kStride = uint64_t(kSets) * kLineBytes;

// Stores to the line finish in the banks before the next step
void drain_stores(Env& env) {
  for (int t = 0; t < 2; ++t) {
    if (env.ref.thread(t).depth > 0) continue;
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();
}

// Loads of other lines of the set, enough to push out every way twice
void fill_set(Env& env, int thread, uint64_t base) {
  for (int round = 0; round < 2; ++round)
    for (int i = 0; i < 2 * kWays; ++i) env.do_load(thread, base + kStride * uint64_t(i + 1));
}

}  // namespace

// =============================================================================
// ECC
// =============================================================================
// A tracked partial store meets a double-bit error in a word of its own write
// set. The error is handled before the merge, so the line in the write set
// takes the write-set rule: the owner aborts with ECC and DATA_UE is logged.
STV_TEST(ecc_partial_store_uncorrectable) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.ref.provoked.ecc = true;
  const uint64_t line = kBase;
  const uint64_t word = line + 8;
  env.do_store(0, word, 0x1111222233334444ull);
  drain_stores(env);

  env.apb_write(reg::kErrStatus, 1);
  uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));
  uint32_t ce0 = read(env, reg::cnt_err(reg::kDataCe));
  env.do_tx(0, OP_TXBEGIN);
  // One data bit and one check bit, so the syndrome can never read as poison
  if (!arm(env, reg::kInjData, 3, 5, 66)) return;
  env.do_store(0, word, 0x5555666677778888ull);
  if (!injected(env)) return;
  env.do_store(0, word, 0xabull, 0x01);

  env.run_until([&] { return env.ref.thread(0).doomed; }, 2000, "the ECC abort of the owner");
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_ECC, "TXEND status %d cause %s",
         e->tx_rsp.status, cause_name(e->tx_rsp.cause));
  env.wait_idle();

  uint32_t ue1 = read(env, reg::cnt_err(reg::kDataUe));
  uint32_t ce1 = read(env, reg::cnt_err(reg::kDataCe));
  EXPECT(env, ue1 == ue0 + 1, "CNT_ERR_DATA_UE rose by %u, 1 expected", ue1 - ue0);
  EXPECT(env, ce1 == ce0, "CNT_ERR_DATA_CE rose by %u on a double-bit error", ce1 - ce0);
  uint32_t status = read(env, reg::kErrStatus);
  uint64_t addr = err_addr(env);
  EXPECT(env, (status & 1) && ((status >> 4) & 15) == uint32_t(reg::kDataUe) && ((status >> 8) & 7) == 2 &&
                  (status & 4) && addr == word,
         "ERR_STATUS 0x%08x ERR_ADDR 0x%llx, DATA_UE in unit DATA at 0x%llx expected", status,
         (unsigned long long)addr, (unsigned long long)word);

  // The abort invalidated the line, so the pre-transaction word comes back
  if (Log::get().stopped()) return;
  OpP l = env.do_load(1, word);
  EXPECT(env, l->ld_rsp.status == LD_OK && l->ld_rsp.data == 0x1111222233334444ull,
         "load after the abort returned %s 0x%llx", status_name(l->ld_rsp.status),
         (unsigned long long)l->ld_rsp.data);
}

// A single-bit error in a dirty line is corrected on the eviction path
STV_TEST(ecc_line_read_single_bit) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  const uint64_t line = kBase + 0x1000;
  const uint64_t word = line + 16;
  const uint64_t value = 0x0123456789abcdefull;
  env.do_store(0, line, 0x77);
  drain_stores(env);

  env.apb_write(reg::kErrStatus, 1);
  uint32_t ce0 = read(env, reg::cnt_err(reg::kDataCe));
  uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));
  if (!arm(env, reg::kInjData, 1, 17, 17)) return;
  env.do_store(0, word, value);
  if (!injected(env)) return;

  fill_set(env, 1, line);
  env.wait_idle();

  uint32_t ce1 = read(env, reg::cnt_err(reg::kDataCe));
  uint32_t ue1 = read(env, reg::cnt_err(reg::kDataUe));
  const LineData& mem = env.home.memory(line_of(line));
  EXPECT(env, mem.word[2] == value && !(mem.poison & 0x04),
         "written-back word 0x%llx poison 0x%02x, 0x%llx expected", (unsigned long long)mem.word[2], mem.poison,
         (unsigned long long)value);
  EXPECT(env, ce1 == ce0 + 1, "CNT_ERR_DATA_CE rose by %u, 1 expected", ce1 - ce0);
  EXPECT(env, ue1 == ue0, "CNT_ERR_DATA_UE rose by %u on a single-bit error", ue1 - ue0);
  uint32_t status = read(env, reg::kErrStatus);
  uint64_t addr = err_addr(env);
  EXPECT(env, (status & 1) && ((status >> 4) & 15) == uint32_t(reg::kDataCe) && ((status >> 8) & 7) == 2 &&
                  (status & 4) && addr == word,
         "ERR_STATUS 0x%08x ERR_ADDR 0x%llx, DATA_CE in unit DATA at 0x%llx expected", status,
         (unsigned long long)addr, (unsigned long long)word);

  if (Log::get().stopped()) return;
  OpP l = env.do_load(0, word);
  EXPECT(env, l->ld_rsp.status == LD_OK && l->ld_rsp.data == value, "reload returned %s 0x%llx",
         status_name(l->ld_rsp.status), (unsigned long long)l->ld_rsp.data);
}

// =============================================================================
// Tag parity
// =============================================================================
// Every copy of the tag of a clean line read by a transaction has bad parity:
// the line is invalidated, TAG_PARITY is logged and the reader aborts with ECC
STV_TEST(tag_parity_all_copies) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.ref.provoked.ecc = true;
  env.ref.provoked.parity = true;
  const uint64_t line = kBase + 0x2000;
  env.apb_write(reg::kErrStatus, 1);
  uint32_t p0 = read(env, reg::cnt_err(reg::kTagParity));
  uint32_t f0 = read(env, reg::cnt_err(reg::kTagFatal));

  env.do_tx(0, OP_TXBEGIN);
  if (!arm(env, reg::kInjTag, 1, 31, 31, 15)) return;
  // The miss is issued again through the pipe after the install, so it can
  // meet the bad tag itself and return LD_ABORTED
  OpP fill = env.do_load(0, line);
  if (!injected(env)) return;
  EXPECT(env, fill->ld_rsp.status == LD_OK || fill->ld_rsp.status == LD_ABORTED, "tracked fill load returned %s",
         status_name(fill->ld_rsp.status));

  OpP other = env.do_load(1, line + 8);
  EXPECT(env, other->ld_rsp.status == LD_OK, "load through the bad tag returned %s",
         status_name(other->ld_rsp.status));
  env.run_until([&] { return env.ref.thread(0).doomed; }, 2000, "the ECC abort of the reader");
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_ECC, "TXEND status %d cause %s",
         e->tx_rsp.status, cause_name(e->tx_rsp.cause));
  env.wait_idle();

  uint32_t p1 = read(env, reg::cnt_err(reg::kTagParity));
  uint32_t f1 = read(env, reg::cnt_err(reg::kTagFatal));
  EXPECT(env, p1 == p0 + 1, "CNT_ERR_TAG_PARITY rose by %u, 1 expected", p1 - p0);
  EXPECT(env, f1 == f0, "CNT_ERR_TAG_FATAL rose by %u for a clean line", f1 - f0);
  uint32_t status = read(env, reg::kErrStatus);
  uint64_t addr = err_addr(env);
  EXPECT(env, (status & 1) && ((status >> 4) & 15) == uint32_t(reg::kTagParity) && ((status >> 8) & 7) == 1 &&
                  (status & 4) && addr == line,
         "ERR_STATUS 0x%08x ERR_ADDR 0x%llx, TAG_PARITY in unit TAG at 0x%llx expected", status,
         (unsigned long long)addr, (unsigned long long)line);

  if (Log::get().stopped()) return;
  OpP again = env.do_load(0, line);
  EXPECT(env, again->ld_rsp.status == LD_OK, "load after the repair returned %s", status_name(again->ld_rsp.status));
}

// =============================================================================
// Victim buffer
// =============================================================================
STV_TEST(vb_two_entries_readback) {
  bring_up(env);
  const uint64_t a = kBase + 0x3000;
  const uint64_t b = a + kStride;
  const uint64_t va = 0xaaaa000000000001ull;
  const uint64_t vb = 0xbbbb000000000002ull;
  uint64_t a_reqs = 0;
  env.per_cycle = [&](uint64_t) {
    if (env.out_.req_valid && (env.out_.req.line == line_of(a) || env.out_.req.line == line_of(b)) &&
        env.out_.req.op <= REQ_UPGRADE)
      ++a_reqs;
  };
  env.do_store(0, a, 1);
  env.do_store(0, b, 2);
  drain_stores(env);

  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, a, va);
  env.do_store(0, b, vb);
  env.do_tx(0, OP_TXSTAT);
  // Other lines of the set, read by the sibling, push A and B out
  for (int round = 0; round < 2; ++round)
    for (int i = 0; i < 2 * kWays; ++i) env.do_load(1, a + kStride * uint64_t(i + 2));
  env.wait_idle();
  EXPECT(env, !env.ref.thread(0).doomed, "the owner was aborted while its lines moved to the victim buffer");
  uint64_t reqs0 = a_reqs;

  OpP lb = env.do_load(0, b);
  OpP la = env.do_load(0, a);
  EXPECT(env, lb->ld_rsp.status == LD_OK && lb->ld_rsp.data == vb, "load of B returned %s 0x%llx, 0x%llx expected",
         status_name(lb->ld_rsp.status), (unsigned long long)lb->ld_rsp.data, (unsigned long long)vb);
  EXPECT(env, la->ld_rsp.status == LD_OK && la->ld_rsp.data == va, "load of A returned %s 0x%llx, 0x%llx expected",
         status_name(la->ld_rsp.status), (unsigned long long)la->ld_rsp.data, (unsigned long long)va);
  EXPECT(env, a_reqs == reqs0, "the owner's loads of its victim buffer lines sent %llu fabric reads",
         (unsigned long long)(a_reqs - reqs0));

  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_OK, "TXEND status %d cause %s", e->tx_rsp.status, cause_name(e->tx_rsp.cause));

  // Push both lines out to memory
  for (int round = 0; round < 2; ++round)
    for (int i = 0; i < 2 * kWays; ++i) env.do_load(1, a + kStride * uint64_t(i + 2));
  env.wait_idle();
  env.per_cycle = nullptr;
  uint64_t ma = env.home.memory(line_of(a)).word[0];
  uint64_t mb = env.home.memory(line_of(b)).word[0];
  EXPECT(env, ma == va && mb == vb, "memory holds A 0x%llx and B 0x%llx after the commit", (unsigned long long)ma,
         (unsigned long long)mb);
}

// =============================================================================
// Id reuse after a resend
// =============================================================================
// Every original answer is held back for longer than the test runs, and the
// resend is answered at once. A resent id must then rest for FAB_TIMEOUT
// cycles. The held answers are never delivered, because a stale answer that
// arrives after two reuses of its id carries a current generation.
STV_TEST(fabric_resend_id_quarantine) {
  bring_up(env);
  const uint64_t timeout = 64;
  env.ref.provoked.fabric = true;
  env.apb_write(reg::kFabTimeout, uint32_t(timeout));
  env.home.config().fab_timeout = timeout;
  env.home.config().late_answer = 1.0;
  env.home.config().late_cycles = uint64_t(1) << 40;

  struct IdWatch {
    bool resent = false;
    int resend_gen = 0;
    int taken_gen = 0;
    uint64_t taken = 0;        // first answer after the resend, 0 while none
    bool other = false;        // the second answer arrived
  };
  IdWatch ids[kFabIdToken];
  uint64_t windows = 0;
  uint64_t reuses_after = 0;
  uint64_t violations = 0;
  uint64_t min_gap = ~uint64_t(0);

  auto answer_seen = [&](int id, int gen, uint64_t c) {
    if (id < 0 || id >= kFabIdToken) return;
    IdWatch& w = ids[id];
    if (!w.resent) return;
    if (!w.taken) {
      w.taken = c;
      w.taken_gen = gen;
      ++windows;
    } else if (gen != w.taken_gen) {
      w.other = true;
    }
  };
  env.per_cycle = [&](uint64_t c) {
    if (env.in_.rsp_valid) answer_seen(env.in_.rsp.id, env.in_.rsp.gen, c);
    if (env.in_.rdat_valid) answer_seen(env.in_.rdat.id, env.in_.rdat.gen, c);
    if (!env.out_.req_valid) return;
    const FabReq& q = env.out_.req;
    if (q.id < 0 || q.id >= kFabIdToken || q.op == REQ_COMP_ACK) return;
    IdWatch& w = ids[q.id];
    if (q.resend) {
      w = IdWatch();
      w.resent = true;
      w.resend_gen = q.gen;
      return;
    }
    if (w.resent && w.taken) {
      if (!w.other && c < w.taken + timeout) {
        ++violations;
        STV_FAIL(c, "fabric: id %d reused %llu cycles after its resend took an answer, with the other answer "
                    "still out (FAB_TIMEOUT %llu)", q.id, (unsigned long long)(c - w.taken),
                 (unsigned long long)timeout);
      } else {
        ++reuses_after;
        if (!w.other) min_gap = std::min(min_gap, c - w.taken);
      }
    }
    w = IdWatch();
  };

  std::vector<OpP> ops;
  for (int i = 0; i < 96; ++i) ops.push_back(env.core.load(i & 1, kBase + 0x40000 + 0x40 * uint64_t(i)));
  for (auto& op : ops) env.wait(op, 60000);
  env.run(4 * timeout);
  env.per_cycle = nullptr;

  int ok = 0;
  for (auto& op : ops) ok += op->ld_rsp.status == LD_OK;
  printf("fabric_resend_id_quarantine: %llu resends, %llu resent ids took an answer, %llu reused afterwards "
         "(closest %llu cycles after the answer), %d of %zu loads OK\n",
         (unsigned long long)env.home.stats().resends, (unsigned long long)windows,
         (unsigned long long)reuses_after, (unsigned long long)min_gap, ok, ops.size());
  EXPECT(env, windows > 0, "no resent request took an answer, so the rule was never exercised");
  EXPECT(env, reuses_after > 0, "no resent id was used again, so the rule was never exercised");
  EXPECT(env, violations == 0, "%llu early reuses", (unsigned long long)violations);
  EXPECT(env, ok == int(ops.size()), "%d of %zu loads were not answered LD_OK with every resend answered at once",
         int(ops.size()) - ok, ops.size());
}
