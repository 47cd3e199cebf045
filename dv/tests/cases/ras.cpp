// =============================================================================
// ras.cpp : error injection, poison and fabric timeouts
// =============================================================================
#include "case_tools.h"
#include "env.h"
#include "inject.h"
#include "regs.h"
#include "traffic.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80040000ull;

}  // namespace

// =============================================================================
// Directed injections
// =============================================================================
STV_TEST(inject_single_bit) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  for (int i = 0; i < 8; ++i) env.do_store(0, kBase + 0x40 * uint64_t(i), 1);
  env.wait_idle();
  for (int i = 0; i < 24 && !Log::get().stopped(); ++i) {
    uint64_t a = kBase + 0x40 * uint64_t(i % 8) + 8 * uint64_t(i / 8);
    inj.data_error(a, 0x5a5a000000000000ull | uint64_t(i), 1);
  }
  uint32_t status = read(env, reg::kErrStatus);
  EXPECT(env, (status & 1) && ((status >> 4) & 15) == reg::kDataCe, "ERR_STATUS 0x%08x after corrected errors", status);
  inj.print();
  EXPECT(env, inj.single_missed() == 0, "%d single-bit errors were not corrected as specified", inj.single_missed());
}

STV_TEST(inject_double_bit_dirty) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.do_store(0, kBase, 1);
  env.wait_idle();
  inj.data_error(kBase + 8, 0x1234, 2);
  inj.print();
  EXPECT(env, inj.list().size() == 1 && inj.list()[0].ok, "a double-bit error in a dirty line was not poisoned");
  // A tracked reader of the poisoned word aborts with ECC
  env.do_tx(1, OP_TXBEGIN);
  OpP l = env.do_load(1, kBase + 8);
  // Section 9.2 gives LD_POISON, and section 5.2 gives LD_ABORTED when the
  // response leaves in or after the cycle of the abort note: both are taken.
  EXPECT(env, l->ld_rsp.status == LD_POISON || l->ld_rsp.status == LD_ABORTED,
         "tracked load of a poisoned word returned %s", status_name(l->ld_rsp.status));
  env.run_until([&] { return env.ref.thread(1).doomed; }, 200, "the ECC abort");
  OpP e = env.do_tx(1, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_ECC, "TXEND %d cause %s",
         e->tx_rsp.status, cause_name(e->tx_rsp.cause));
  EXPECT(env, e->tx_rsp.conflict_valid && e->tx_rsp.conflict_addr == kBase, "ECC abort address 0x%llx valid %d",
         (unsigned long long)e->tx_rsp.conflict_addr, e->tx_rsp.conflict_valid);
  // A full store replaces the poisoned word
  env.do_store(0, kBase + 8, 0x4444);
  OpP l2 = env.do_load(0, kBase + 8);
  EXPECT(env, l2->ld_rsp.status == LD_OK, "load after a full store over poison returned %s",
         status_name(l2->ld_rsp.status));
}

STV_TEST(poison_fill) {
  bring_up(env);
  env.ref.provoked.poison = true;
  env.home.config().poison_fill = 1.0;
  OpP l = env.do_load(0, kBase + 0x1000);
  env.home.config().poison_fill = 0.0;
  EXPECT(env, l->ld_rsp.status == LD_POISON, "load of a word received poisoned returned %s",
         status_name(l->ld_rsp.status));
  uint32_t n = read(env, reg::cnt_err(reg::kDataPoison));
  EXPECT(env, n >= 1, "CNT_ERR_DATA_POISON reads %u", n);
  uint32_t status = read(env, reg::kErrStatus);
  EXPECT(env, (status & 1) == 0, "DATA_POISON was captured in the error log (ERR_STATUS 0x%08x)", status);
}

// =============================================================================
// One error per 1,000 accesses over 200,000 accesses
// =============================================================================
// Plain and transactional hits run on both threads. Every 1,000 accesses the
// traffic pauses, one error is injected into a store and the word is read
// back. One injection in ten is a double-bit error.
STV_TEST(inject_errors) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  const uint64_t accesses = env.opt.cycles_given ? env.opt.cycles : 200000;
  const double rate = env.opt.inject_given ? env.opt.inject : 1e-3;
  const uint64_t every = uint64_t(1.0 / rate);
  const int lines = 64;
  auto addr = [&](uint64_t r) { return kBase + (r % uint64_t(lines)) * kLineBytes + 8 * ((r >> 8) & 7); };
  for (int i = 0; i < lines; ++i) env.core.store(0, addr(uint64_t(i)), 1);
  env.wait_idle(100000);

  uint64_t done = 0;
  uint64_t next = every;
  uint64_t serial = 0;
  while (done < accesses && !Log::get().stopped()) {
    for (int t = 0; t < 2; ++t) {
      if (env.core.queued(t) > 8) continue;
      for (int k = 0; k < 4; ++k) {
        if (env.rng.chance(0.3))
          env.core.store(t, addr(env.rng.next()), (uint64_t(0xE0 + t) << 56) | (++serial << 8));
        else
          env.core.load(t, addr(env.rng.next()), int(env.rng.below(4)) == 0 ? SIZE_4 : SIZE_8);
      }
    }
    env.tick();
    done = env.core.loads_ok + env.core.stores_accepted;
    if (done >= next) {
      next += every;
      env.wait_idle(50000);
      int bits = env.rng.chance(0.1) ? 2 : 1;
      uint64_t a = addr(env.rng.next());
      inj.data_error(a, (uint64_t(0xEE) << 56) | (++serial << 8), bits);
      // A poisoned word is overwritten so that the traffic does not trip on it
      if (bits == 2) env.do_store(0, a, (uint64_t(0xEF) << 56) | (++serial << 8));
    }
  }
  inj.print();
  printf("inject_errors: %llu accesses, %zu injections\n", (unsigned long long)done, inj.list().size());
  EXPECT(env, inj.single_missed() == 0, "%d single-bit errors were not corrected as specified", inj.single_missed());
  int missed = 0;
  for (const auto& i : inj.list()) missed += !i.ok;
  EXPECT(env, missed == 0, "%d injected errors were not handled as specified", missed);
}

// =============================================================================
// Fabric timeouts
// =============================================================================
STV_TEST(fabric_timeout_resend) {
  bring_up(env);
  env.apb_write(reg::kFabTimeout, 300);
  env.home.config().fab_timeout = 300;
  env.home.config().late_answer = 0.5;
  env.home.config().late_cycles = 400;
  std::vector<OpP> ops;
  for (int i = 0; i < 32; ++i) ops.push_back(env.core.load(i & 1, kBase + 0x8000 + 0x40 * uint64_t(i)));
  for (int i = 0; i < 8; ++i) env.core.store(0, kBase + 0xA000 + 0x40 * uint64_t(i), 0x77 + uint64_t(i));
  for (auto& op : ops) env.wait(op, 40000);
  env.wait_idle(40000);
  for (auto& op : ops)
    EXPECT(env, op->ld_rsp.status == LD_OK, "load 0x%llx ended %s", (unsigned long long)op->ld.addr,
           status_name(op->ld_rsp.status));
  uint32_t first = read(env, reg::cnt_err(reg::kFabTimeoutClass));
  uint32_t fatal = read(env, reg::cnt_err(reg::kFabFatal));
  printf("fabric_timeout_resend: %llu resends seen, FAB_TIMEOUT count %u, FAB_FATAL count %u\n",
         (unsigned long long)env.home.stats().resends, first, fatal);
  EXPECT(env, env.home.stats().resends > 0, "no request was resent although answers came late");
  EXPECT(env, first == env.home.stats().resends, "FAB_TIMEOUT counts %u, %llu resends were seen", first,
         (unsigned long long)env.home.stats().resends);
  EXPECT(env, fatal == 0, "FAB_FATAL counted %u with every answer inside two timeouts", fatal);
}

// =============================================================================
// Parity injections
// =============================================================================

// A tag flipped in the load port 0 copy only: that port replays and repairs
STV_TEST(inject_tag_parity) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  uint32_t c0 = read(env, reg::cnt_err(reg::kTagParity));
  if (!arm(env, reg::kInjTag, 1, 3, 3, 1)) return;
  OpP fill = env.do_load(1, kBase + 0x9000, SIZE_8, 1);
  if (!injected(env)) return;
  OpP a = env.do_load(0, kBase + 0x9000, SIZE_8, 0);
  OpP b = env.do_load(0, kBase + 0x9008, SIZE_8, 0);
  uint32_t c1 = read(env, reg::cnt_err(reg::kTagParity));
  EXPECT(env, fill->ld_rsp.status == LD_OK && a->ld_rsp.status == LD_OK && b->ld_rsp.status == LD_OK,
         "loads around a tag parity error failed");
  EXPECT(env, a->replays >= 1, "a load through the copy with bad parity was not replayed");
  EXPECT(env, b->replays == 0, "the entry was not repaired: the next load replayed too");
  EXPECT(env, c1 == c0 + 1, "CNT_ERR_TAG_PARITY rose by %u, 1 expected", c1 - c0);
}

// A state word with bad parity, found by the commit flash that clears it:
// both threads in a transaction abort with TXS_PARITY, the abort wins over
// the commit, and the line leaves poisoned
STV_TEST(inject_state_parity) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  const uint64_t a = kBase + 0xA000;
  env.do_load(0, a);
  env.do_tx(0, OP_TXBEGIN);
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(1, kBase + 0xA400);
  env.apb_write(reg::kErrStatus, 1);
  uint32_t c0 = read(env, reg::cnt_err(reg::kStateParity));
  uint64_t poisoned0 = env.home.stats().poisoned_beats;
  if (!arm(env, reg::kInjState, 1, 8, 8)) return;
  env.do_load(0, a);  // sets R: a single-line state word write
  if (!injected(env)) return;
  OpP e0 = env.do_tx(0, OP_TXEND);
  env.run_until([&] { return env.ref.thread(1).doomed; }, 2000, "thread 1 to abort with TXS_PARITY");
  OpP e1 = env.do_tx(1, OP_TXEND);
  EXPECT(env, e0->tx_rsp.status == TX_ABORTED && e0->tx_rsp.cause == CAUSE_TXS_PARITY,
         "TXEND over a bad state word: status %d cause %s", e0->tx_rsp.status, cause_name(e0->tx_rsp.cause));
  EXPECT(env, e1->tx_rsp.cause == CAUSE_TXS_PARITY, "thread 1 cause %s", cause_name(e1->tx_rsp.cause));
  env.wait_idle();
  uint32_t c1 = read(env, reg::cnt_err(reg::kStateParity));
  EXPECT(env, c1 == c0 + 1, "CNT_ERR_STATE_PARITY rose by %u, 1 expected", c1 - c0);
  // The core and the home node can be idle while the flush's writeback still
  // waits inside the L1, so its beats are awaited with a bound
  env.run_until([&] { return env.home.stats().poisoned_beats >= poisoned0 + 2; }, 200,
                "the line to be written back poisoned");
  expect_state_parity_log(env, a);
}

// A signature word with bad parity: a snoop lookup finds it and both threads
// in a transaction abort with TXS_PARITY
STV_TEST(inject_sig_parity) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.ref.provoked.parity = true;
  const uint64_t stride = uint64_t(kSets) * kLineBytes;
  env.do_tx(0, OP_TXBEGIN);
  uint32_t c0 = read(env, reg::cnt_err(reg::kSigParity));
  if (!arm(env, reg::kInjSig, 1, 64, 64)) return;
  for (int i = 0; i < kWays + 2; ++i) env.do_load(0, kBase + 0xB000 + stride * uint64_t(i));
  if (!injected(env)) return;
  env.home.send_snoop_to_l1(SNP_INV, line_of(kBase + 0x20000), env.cycle());
  env.run_until([&] { return env.ref.thread(0).doomed; }, 2000, "thread 0 to abort with TXS_PARITY");
  OpP e0 = env.do_tx(0, OP_TXEND);
  EXPECT(env, e0->tx_rsp.cause == CAUSE_TXS_PARITY, "cause %s", cause_name(e0->tx_rsp.cause));
  uint32_t c1 = read(env, reg::cnt_err(reg::kSigParity));
  EXPECT(env, c1 == c0 + 1, "CNT_ERR_SIG_PARITY rose by %u, 1 expected", c1 - c0);
}

// The same upset on a W line, found by the abort flash: the line keeps its
// valid bit, thread 1 aborts with TXS_PARITY and the line leaves poisoned
STV_TEST(inject_state_parity_abort) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  const uint64_t a = kBase + 0xC000;
  env.do_load(0, a);
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(1, kBase + 0xC400);
  env.do_tx(0, OP_TXBEGIN);
  env.apb_write(reg::kErrStatus, 1);
  uint32_t c0 = read(env, reg::cnt_err(reg::kStateParity));
  uint64_t poisoned0 = env.home.stats().poisoned_beats;
  if (!arm(env, reg::kInjState, 1, 8, 8)) return;
  env.do_store(0, a, 0x5a5a);
  env.do_tx(0, OP_TXSTAT);  // the store is performed: W is set
  if (!injected(env)) return;
  env.do_tx(0, OP_TXABORT, false, 3);
  env.run_until([&] { return env.ref.thread(1).doomed; }, 2000, "thread 1 to abort with TXS_PARITY");
  OpP e1 = env.do_tx(1, OP_TXEND);
  EXPECT(env, e1->tx_rsp.cause == CAUSE_TXS_PARITY, "thread 1 cause %s", cause_name(e1->tx_rsp.cause));
  env.wait_idle();
  uint32_t c1 = read(env, reg::cnt_err(reg::kStateParity));
  EXPECT(env, c1 == c0 + 1, "CNT_ERR_STATE_PARITY rose by %u, 1 expected", c1 - c0);
  // The core and the home node can be idle while the flush's writeback still
  // waits inside the L1, so its beats are awaited with a bound
  env.run_until([&] { return env.home.stats().poisoned_beats >= poisoned0 + 2; }, 200,
                "the line to be written back poisoned");
  expect_state_parity_log(env, a);
}

// A read that is never answered: resent once, then failed. Its loads return
// LD_ERROR, and the transaction with a tracked target in it aborts with FABRIC
STV_TEST(fabric_timeout_fatal) {
  bring_up(env);
  env.ref.provoked.fabric = true;
  env.apb_write(reg::kFabTimeout, 200);
  env.home.config().fab_timeout = 200;
  uint32_t t0 = read(env, reg::cnt_err(reg::kFabTimeoutClass));
  uint32_t f0 = read(env, reg::cnt_err(reg::kFabFatal));
  env.do_tx(0, OP_TXBEGIN);
  env.home.config().mute_l1_reads = 1;
  OpP l = env.core.load(0, kBase + 0xD000);
  env.wait(l, 2000);
  EXPECT(env, l->ld_rsp.status == LD_ERROR || l->ld_rsp.status == LD_ABORTED,
         "load of a failed request returned %s", status_name(l->ld_rsp.status));
  env.run_until([&] { return env.ref.thread(0).doomed; }, 400, "the FABRIC abort");
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_FABRIC, "TXEND %d cause %s",
         e->tx_rsp.status, cause_name(e->tx_rsp.cause));
  EXPECT(env, l->done_cycle >= l->first_accept + 400, "the load failed %llu cycles after acceptance, two timeouts of 200 expected",
         (unsigned long long)(l->done_cycle - l->first_accept));
  uint32_t t1 = read(env, reg::cnt_err(reg::kFabTimeoutClass));
  uint32_t f1 = read(env, reg::cnt_err(reg::kFabFatal));
  EXPECT(env, t1 == t0 + 1 && f1 == f0 + 1, "FAB_TIMEOUT rose by %u and FAB_FATAL by %u, 1 and 1 expected", t1 - t0,
         f1 - f0);
  // The log keeps the first event, the timeout, and counts the fatal one
  uint32_t status = read(env, reg::kErrStatus);
  uint32_t overflow = read(env, reg::kErrOverflow);
  EXPECT(env, (status & 1) && ((status >> 4) & 15) == uint32_t(reg::kFabTimeoutClass) && ((status >> 8) & 7) == 7 &&
                  !(status & 2) && overflow >= 1,
         "ERR_STATUS 0x%08x and ERR_OVERFLOW %u after a timeout and a fatal timeout", status, overflow);
  // The line can be read again
  env.apb_write(reg::kFabTimeout, 0x1000);
  env.home.config().fab_timeout = 0x1000;
  OpP again = env.do_load(1, kBase + 0xD000);
  EXPECT(env, again->ld_rsp.status == LD_OK, "load after the failure returned %s", status_name(again->ld_rsp.status));
}

// Interrupts follow IRQ_STATUS and IRQ_ENABLE
STV_TEST(irq_corrected_error) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.apb_write(reg::kIrqEnable, reg::kIrqCe);
  env.do_store(0, kBase + 0xE000, 1);
  env.wait_idle();
  inj.data_error(kBase + 0xE008, 0x1111, 1);
  env.run(2);
  uint32_t st = read(env, reg::kIrqStatus);
  EXPECT(env, st & reg::kIrqCe, "IRQ_STATUS 0x%08x after a corrected error", st);
  env.run(1);
  EXPECT(env, env.out_.irq, "irq_o low with IRQ_STATUS.CE and IRQ_ENABLE.CE set");
  env.apb_write(reg::kIrqStatus, 0xff);
  env.run(2);
  EXPECT(env, !env.out_.irq, "irq_o high after IRQ_STATUS was cleared");
  env.apb_write(reg::kIrqEnable, 0);
}

// Victim buffer errors: a single-bit error is corrected when the owner reads
// the line back, a double-bit error in a speculative entry aborts its owner
namespace {
void vb_error(Env& env, int bits) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  if (bits == 2) env.ref.provoked.ecc = true;
  const uint64_t stride = uint64_t(kSets) * kLineBytes;
  const int lines = kWays + 2;
  uint32_t ce0 = read(env, reg::cnt_err(reg::kDataCe));
  uint32_t ue0 = read(env, reg::cnt_err(10));
  env.do_tx(0, OP_TXBEGIN);
  if (!arm(env, reg::kInjVb, bits == 2 ? 3 : 1, 5, 40)) return;
  for (int i = 0; i < lines; ++i) env.do_store(0, kBase + 0xF000 + stride * uint64_t(i), 0xf00 + uint64_t(i));
  env.do_tx(0, OP_TXSTAT);
  if (!injected(env)) return;
  for (int i = 0; i < lines && !env.ref.thread(0).doomed; ++i) env.do_load(0, kBase + 0xF000 + stride * uint64_t(i));
  if (bits == 2) env.run_until([&] { return env.ref.thread(0).doomed; }, 400, "the ECC abort");
  OpP e = env.do_tx(0, OP_TXEND);
  uint32_t ce1 = read(env, reg::cnt_err(reg::kDataCe));
  uint32_t ue1 = read(env, reg::cnt_err(10));
  if (bits == 1) {
    EXPECT(env, e->tx_rsp.status == TX_OK, "TXEND after a corrected victim buffer error: %d cause %s",
           e->tx_rsp.status, cause_name(e->tx_rsp.cause));
    EXPECT(env, ce1 == ce0 + 1, "DATA_CE rose by %u, 1 expected", ce1 - ce0);
  } else {
    EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_ECC, "TXEND %d cause %s",
           e->tx_rsp.status, cause_name(e->tx_rsp.cause));
    EXPECT(env, ue1 == ue0 + 1, "VB_UE rose by %u, 1 expected", ue1 - ue0);
  }
  for (int i = 0; i < lines; ++i) env.do_load(1, kBase + 0xF000 + stride * uint64_t(i));
}
}  // namespace

STV_TEST(inject_vb_single_bit) { vb_error(env, 1); }
STV_TEST(inject_vb_double_bit) { vb_error(env, 2); }

// A corrected word is written back while stores to the word follow: the
// stores' data must stay
STV_TEST(meet_correction_store) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  for (int round = 0; round < 6 && !Log::get().stopped(); ++round) {
    uint64_t a = kBase + 0x11000 + 0x40 * uint64_t(round);
    env.do_store(0, a, 1);
    env.wait_idle();
    for (int t = 0; t < 2; ++t) {
      env.do_tx(t, OP_TXBEGIN);
      env.do_tx(t, OP_TXEND);
    }
    if (!arm(env, reg::kInjData, 1, 7 + round, 7 + round)) return;
    env.do_store(0, a, 0x1000 + uint64_t(round));
    if (!injected(env)) return;
    // The load finds the error; the stores land around its write-back
    OpP ld = env.core.load(1, a);
    OpP st0 = env.core.store(0, a, 0x2000 + uint64_t(round));
    st0->not_before = env.cycle() + uint64_t(round % 3);
    env.core.store(0, a, 0x3000 + uint64_t(round), 0x0f);
    env.wait(ld);
    env.wait_idle();
    OpP check = env.do_load(1, a);
    EXPECT(env, check->ld_rsp.status == LD_OK, "load after the correction and the stores ended %s",
           status_name(check->ld_rsp.status));
  }
}

// =============================================================================
// Poisoned data on the fabric
// =============================================================================
// A double-bit error is stored into word 3 of a dirty line, and the line then
// leaves the cache through a snoop or an eviction. The word must leave on
// WDAT with its poison bit set and every other word must carry the serial
// image. The home node keeps the poison, so the line comes back poisoned.
namespace {

constexpr int kPoisonWord = 3;

// Whole lines sent on WDAT, by line address
struct Outgoing {
  struct Line {
    uint64_t cycle = 0;
    bool snoop = false;
    int op = -1;
    LineData data;
    int beats = 0;
    bool poison_ok(int word) const { return data.poison == (1u << word); }
  };

  explicit Outgoing(Env& env) : env_(env), snoop_sent_(env.home.on_snoop_sent) {
    env.home.on_snoop_sent = [this](uint64_t c, const FabSnp& s) {
      snoop_line_[s.id] = s.line;
      if (snoop_sent_) snoop_sent_(c, s);
    };
    env.home.on_l1_request = [this](uint64_t, const FabReq& q) {
      if (q.op >= REQ_WB_FULL && q.op <= REQ_WB_KEEP_SHARED && !q.resend) {
        writeback_line_[q.id] = q.line;
        writeback_op_[q.id] = q.op;
      }
    };
    env.per_cycle = [this](uint64_t c) { sample(c); };
  }
  ~Outgoing() {
    env_.home.on_snoop_sent = snoop_sent_;
    env_.per_cycle = nullptr;
    env_.home.on_l1_request = nullptr;
  }

  void sample(uint64_t cycle) {
    const DutOutputs& out = env_.out_;
    if (!out.wdat_valid) return;
    const FabWdat& w = out.wdat;
    auto& table = w.snoop ? snoop_line_ : writeback_line_;
    if (!table.count(w.id)) return;
    uint64_t line = table[w.id];
    Line& l = open_[{w.snoop, w.id}];
    for (int i = 0; i < 4; ++i) l.data.word[4 * w.beat + i] = w.data.word[i];
    l.data.poison |= uint8_t((w.data.poison & 0xf) << (4 * w.beat));
    if (++l.beats < 2) return;
    l.cycle = cycle;
    l.snoop = w.snoop;
    l.op = w.snoop ? -1 : writeback_op_[w.id];
    sent_[line].push_back(l);
    open_.erase({w.snoop, w.id});
  }

  const std::vector<Line>* find(uint64_t line) const {
    auto it = sent_.find(line);
    return it == sent_.end() ? nullptr : &it->second;
  }

 private:
  Env& env_;
  std::function<void(uint64_t, const FabSnp&)> snoop_sent_;
  std::map<int, uint64_t> snoop_line_;
  std::map<int, uint64_t> writeback_line_;
  std::map<int, int> writeback_op_;
  std::map<std::pair<bool, int>, Line> open_;
  std::map<uint64_t, std::vector<Line>> sent_;
};

// Every word of `base` written by thread 0 and performed, then a double-bit
// error stored into word kPoisonWord. Returns false if the flip never landed.
bool dirty_line_with_error(Env& env, uint64_t base) {
  env.ref.provoked.ecc = true;
  env.ref.provoked.poison = true;
  for (int w = 0; w < kLineWords; ++w) env.do_store(0, base + 8 * uint64_t(w), 0x6100 + uint64_t(w));
  for (int t = 0; t < 2; ++t) {
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();
  env.apb_write(reg::kErrStatus, 1);
  // Columns 0x15 and 0x8C: an even syndrome that is not the poison value
  if (!arm(env, reg::kInjData, 3, 5, 40)) return false;
  env.do_store(0, base + 8 * kPoisonWord, 0x6a6a000000000000ull | base);
  if (!injected(env)) return false;
  env.do_tx(0, OP_TXBEGIN);
  env.do_tx(0, OP_TXEND);
  return !Log::get().stopped();
}

// The line left exactly once with the poison on kPoisonWord and the serial
// image in every other word
void check_poisoned_line(Env& env, const Outgoing& out, uint64_t base, bool snoop) {
  const auto* sent = out.find(line_of(base));
  EXPECT(env, sent && sent->size() == 1, "line 0x%llx left on WDAT %zu times, once expected", (unsigned long long)base,
         sent ? sent->size() : size_t(0));
  if (!sent || sent->empty()) return;
  const Outgoing::Line& l = sent->back();
  EXPECT(env, l.snoop == snoop, "line 0x%llx left as %s data, %s data expected", (unsigned long long)base,
         l.snoop ? "snoop" : "writeback", snoop ? "snoop" : "writeback");
  EXPECT(env, l.poison_ok(kPoisonWord), "line 0x%llx left with WDAT poison mask 0x%02x, 0x%02x expected",
         (unsigned long long)base, l.data.poison, 1u << kPoisonWord);
  for (int w = 0; w < kLineWords; ++w) {
    if (w == kPoisonWord) continue;
    uint64_t want = env.serial.committed(base + 8 * uint64_t(w));
    EXPECT(env, l.data.word[w] == want, "word %d of line 0x%llx left as 0x%016llx, the serial image holds 0x%016llx", w,
           (unsigned long long)base, (unsigned long long)l.data.word[w], (unsigned long long)want);
  }
}

// The poisoned word comes back from the home node poisoned, and a full
// store replaces it
void check_refetch(Env& env, uint64_t base) {
  uint32_t p0 = read(env, reg::cnt_err(reg::kDataPoison));
  OpP again = env.do_load(1, base + 8 * kPoisonWord);
  EXPECT(env, again->ld_rsp.status == LD_POISON, "load of the poisoned word after it left returned %s",
         status_name(again->ld_rsp.status));
  OpP other = env.do_load(1, base + 8 * (kPoisonWord + 1));
  EXPECT(env, other->ld_rsp.status == LD_OK, "load of a good word of the refetched line returned %s",
         status_name(other->ld_rsp.status));
  uint32_t p1 = read(env, reg::cnt_err(reg::kDataPoison));
  EXPECT(env, p1 == p0 + 1, "CNT_ERR_DATA_POISON rose by %u on the refetch, 1 expected", p1 - p0);
  env.do_store(0, base + 8 * kPoisonWord, 0x6b6b);
  env.do_tx(0, OP_TXSTAT);  // the store is performed, after an upgrade if the line came back shared
  OpP clean = env.do_load(1, base + 8 * kPoisonWord);
  EXPECT(env, clean->ld_rsp.status == LD_OK, "load after a full store over the poison returned %s",
         status_name(clean->ld_rsp.status));
}

void evict(Env& env, uint64_t base) {
  const uint64_t stride = uint64_t(kSets) * kLineBytes;
  for (int i = 1; i <= 2 * kWays; ++i) env.do_load(0, base + stride * uint64_t(i));
  env.wait_idle();
}

uint32_t err_class(uint32_t status) { return (status >> 4) & 15; }
uint32_t err_unit(uint32_t status) { return (status >> 8) & 7; }

}  // namespace

// A transaction is the first to read the word: LD_POISON, an ECC abort with
// the line's address, DATA_UE, and the later eviction carries the poison
STV_TEST(ecc_dirty_tracked_read) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  Outgoing out(env);
  const uint64_t base = kBase + 0x12000;
  if (!dirty_line_with_error(env, base)) return;
  uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));
  env.do_tx(1, OP_TXBEGIN);
  OpP l = env.do_load(1, base + 8 * kPoisonWord);
  EXPECT(env, l->ld_rsp.status == LD_POISON || l->ld_rsp.status == LD_ABORTED,
         "tracked load of a word with a double-bit error in a dirty line returned %s", status_name(l->ld_rsp.status));
  env.run_until([&] { return env.ref.thread(1).doomed; }, 200, "the ECC abort");
  OpP e = env.do_tx(1, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_ECC, "TXEND %d cause %s",
         e->tx_rsp.status, cause_name(e->tx_rsp.cause));
  EXPECT(env, e->tx_rsp.conflict_valid && e->tx_rsp.conflict_addr == base, "ECC abort address 0x%llx valid %d",
         (unsigned long long)e->tx_rsp.conflict_addr, e->tx_rsp.conflict_valid);
  uint32_t ue1 = read(env, reg::cnt_err(reg::kDataUe));
  uint32_t status = read(env, reg::kErrStatus);
  EXPECT(env, ue1 == ue0 + 1, "DATA_UE rose by %u, 1 expected", ue1 - ue0);
  EXPECT(env, (status & 1) && err_class(status) == uint32_t(reg::kDataUe) && err_unit(status) == 2,
         "ERR_STATUS 0x%08x after an uncorrectable error in the banks", status);
  // The word stays poisoned in place, so a second read is not a new error
  OpP plain = env.do_load(0, base + 8 * kPoisonWord);
  EXPECT(env, plain->ld_rsp.status == LD_POISON, "second load of the word returned %s",
         status_name(plain->ld_rsp.status));
  evict(env, base);
  check_poisoned_line(env, out, base, false);
  const auto* sent = out.find(line_of(base));
  if (sent && !sent->empty())
    EXPECT(env, sent->back().op == REQ_WB_FULL, "the evicted line left as %s, WB_FULL expected",
           req_name(sent->back().op));
  uint32_t ue2 = read(env, reg::cnt_err(reg::kDataUe));
  EXPECT(env, ue2 == ue1, "DATA_UE rose by %u more after the word was poisoned", ue2 - ue1);
  check_refetch(env, base);
}

// No read before the line leaves: the snoop's data read finds the error
STV_TEST(ecc_dirty_snoop_poison) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  Outgoing out(env);
  const uint64_t base = kBase + 0x13000;
  if (!dirty_line_with_error(env, base)) return;
  uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));
  env.home.send_snoop_to_l1(SNP_INV, line_of(base), env.cycle());
  env.wait_idle();
  check_poisoned_line(env, out, base, true);
  uint32_t ue1 = read(env, reg::cnt_err(reg::kDataUe));
  EXPECT(env, ue1 == ue0 + 1, "DATA_UE rose by %u when the snoop found the error, 1 expected", ue1 - ue0);
  check_refetch(env, base);
}

// No read before the line leaves: the eviction's read finds the error
STV_TEST(ecc_dirty_eviction_poison) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  Outgoing out(env);
  const uint64_t base = kBase + 0x14000;
  if (!dirty_line_with_error(env, base)) return;
  uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));
  evict(env, base);
  check_poisoned_line(env, out, base, false);
  uint32_t ue1 = read(env, reg::cnt_err(reg::kDataUe));
  EXPECT(env, ue1 == ue0 + 1, "DATA_UE rose by %u when the eviction found the error, 1 expected", ue1 - ue0);
  check_refetch(env, base);
}
