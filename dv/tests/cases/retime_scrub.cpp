// =============================================================================
// retime_scrub.cpp : scrub actions against a commit and a reset
// =============================================================================
#include <cstdio>

#include "case_tools.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kScrubBase = 0x80f40000ull;
constexpr int kWord = 3;
constexpr uint32_t kInterval = 2;
constexpr uint64_t kSweepLimit = 40000;
constexpr uint64_t kSettle = 40;

const uint64_t kReference = kScrubBase + 8 * kWord;
const uint64_t kTarget = kScrubBase + kLineBytes + 8 * kWord;

void fence(Env& env) {
  for (int t = 0; t < 2; ++t) {
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();
}

// Dirty line with a single-bit error in the word, holding `value`
bool plant_single(Env& env, uint64_t addr, uint64_t value) {
  env.do_store(0, addr, value ^ 0xffff);
  fence(env);
  if (!arm(env, reg::kInjData, 1, 5, 5)) return false;
  env.do_store(0, addr, value);
  if (!injected(env)) return false;
  fence(env);
  return !Log::get().stopped();
}

// The target line is made dirty and then clean by the copy of thread 0's
// first tracked store, so the store's own bank write takes the double-bit
// flip and the line ends in thread 0's write set
bool plant_write_set_error(Env& env, uint64_t value) {
  env.do_store(1, kTarget - 8 * kWord, value ^ 0x5a5a);
  env.do_store(1, kTarget, value ^ 0xa5a5);
  fence(env);
  if (!arm(env, reg::kInjData, 3, 5, 66)) return false;
  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, kTarget, value);
  if (!injected(env)) return false;
  return !Log::get().stopped();
}

// Rising edges of irq_o, counted from the scrub start
struct IrqWatch {
  bool last = false;
  uint64_t rise = 0;
};

void watch(Env& env, IrqWatch& irq, const std::function<void(uint64_t)>& at_rise) {
  env.per_cycle = [&env, &irq, at_rise](uint64_t cycle) {
    const bool level = env.out_.irq;
    if (level && !irq.last && !irq.rise) {
      irq.rise = cycle;
      if (at_rise) at_rise(cycle);
    }
    irq.last = level;
  };
}

void clear_irq(Env& env, IrqWatch& irq) {
  env.apb_write(reg::kIrqStatus, reg::kIrqCe | reg::kIrqUe);
  env.apb_write(reg::kErrStatus, 1);
  irq.rise = 0;
}

}  // namespace

// =============================================================================
// Commit in the cycles around a scrub ECC abort
// =============================================================================
// Word 3 of line R (set 0) holds a single-bit error, and word 3 of line X
// (set 1) holds a double-bit error written by thread 0's tracked store, so
// X is in thread 0's write set. The scrubber reports R and then X a fixed
// distance apart for a given way of X, which the first visit measures and
// each visit measures again for the next. In each later visit thread 0's
// TXEND is accepted at a swept offset from X's predicted report.
// A TXEND that commits before the scrubber samples the line leaves X dirty
// outside every write set, so the scrubber poisons the word in place. One
// that does not commit first must lose to the scrubber's ECC abort. Either
// way DATA_UE counts the error exactly once, including the count of a later
// load of the word, which returns LD_POISON after a commit.
STV_TEST(retime_scrub_commit_meet) {
  constexpr int kFirst = -14;
  constexpr int kLast = 4;
  bring_up(env);
  env.ref.provoked.ecc = true;
  env.apb_write(reg::kCtrl, 0);
  env.apb_write(reg::kScrubInterval, kInterval);
  env.apb_write(reg::kIrqEnable, reg::kIrqCe | reg::kIrqUe);

  IrqWatch irq;
  uint64_t at_r = 0;
  int64_t distance = 0;
  int offset = 0;
  OpP end;
  watch(env, irq, [&](uint64_t cycle) {
    if (at_r) return;
    at_r = cycle;
    if (distance) {
      end = env.core.txop(0, OP_TXEND);
      end->not_before = uint64_t(int64_t(cycle) + distance + offset);
    }
  });

  uint64_t trial = 0;
  auto rearm = [&]() -> bool {
    env.apb_write(reg::kCtrl, 0);
    clear_irq(env, irq);
    const uint64_t planted = 0x6d00000000000000ull | (trial++ << 8);
    if (!plant_single(env, kReference, planted | 1)) return false;
    if (!plant_write_set_error(env, planted | 2)) return false;
    clear_irq(env, irq);
    at_r = 0;
    env.apb_write(reg::kCtrl, 1);
    return true;
  };
  auto visit = [&]() -> uint64_t {
    env.run_until([&] { return irq.rise != 0; }, kSweepLimit, "the scrubber to report R");
    if (!irq.rise) return 0;
    clear_irq(env, irq);
    env.run_until([&] { return irq.rise != 0; }, 400, "the scrubber to report X");
    const uint64_t at_x = irq.rise;
    clear_irq(env, irq);
    return at_x;
  };

  // First visit without a TXEND: the scrubber aborts thread 0
  const uint32_t ue_first = read(env, reg::cnt_err(reg::kDataUe));
  if (!rearm()) return;
  const uint64_t first_x = visit();
  if (!first_x) return;
  distance = int64_t(first_x) - int64_t(at_r);
  env.apb_write(reg::kCtrl, 0);
  OpP first_end = env.do_tx(0, OP_TXEND);
  EXPECT(env, first_end->tx_rsp.status == TX_ABORTED && first_end->tx_rsp.cause == CAUSE_ECC,
         "with no TXEND in the visit, thread 0 ended with status %d cause %s after the scrubber found X",
         first_end->tx_rsp.status, cause_name(first_end->tx_rsp.cause));
  EXPECT(env, read(env, reg::cnt_err(reg::kDataUe)) - ue_first == 1, "the first visit counted %u DATA_UE",
         read(env, reg::cnt_err(reg::kDataUe)) - ue_first);
  printf("retime_scrub_commit_meet: X reported %lld cycles after R\n", (long long)distance);

  int reached = 0;
  int commits = 0;
  int rounds = 0;
  for (int at = kFirst; at <= kLast && !Log::get().stopped(); ++at, ++rounds) {
    offset = at;
    end.reset();
    const uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));
    if (!rearm()) return;
    const uint64_t at_x = visit();
    if (!at_x) return;
    env.run_until([&] { return end && end->done; }, 400, "thread 0's TXEND");
    if (!end || !end->done) return;
    env.apb_write(reg::kCtrl, 0);
    env.wait_idle();
    reached += at_x == at_r + uint64_t(distance);
    distance = int64_t(at_x) - int64_t(at_r);

    // The word after the meeting
    const bool committed = end->tx_rsp.status == TX_OK;
    commits += committed;
    const uint32_t ue_scrub = read(env, reg::cnt_err(reg::kDataUe)) - ue0;
    OpP check = env.do_load(1, kTarget);
    env.run(kSettle);
    const uint32_t ue_total = read(env, reg::cnt_err(reg::kDataUe)) - ue0;
    const int64_t flash = int64_t(end->done_cycle) - 1 - int64_t(at_x);
    printf("retime_scrub_commit_meet: TXEND accepted %lld, flash %lld cycles from X's report: %s, load %s, "
           "DATA_UE +%u then +%u\n",
           (long long)(int64_t(end->accept_cycle) - int64_t(at_x)), (long long)flash,
           committed ? "committed" : cause_name(end->tx_rsp.cause), status_name(check->ld_rsp.status), ue_scrub,
           ue_total);
    EXPECT(env, committed || end->tx_rsp.cause == CAUSE_ECC,
           "flash %lld cycles from X's report: TXEND returned status %d cause %s", (long long)flash,
           end->tx_rsp.status, cause_name(end->tx_rsp.cause));
    EXPECT(env, !committed || check->ld_rsp.status == LD_POISON,
           "flash %lld cycles from X's report: after the commit the word loaded %s", (long long)flash,
           status_name(check->ld_rsp.status));
    EXPECT(env, committed || check->ld_rsp.status == LD_OK,
           "flash %lld cycles from X's report: after the abort the word loaded %s", (long long)flash,
           status_name(check->ld_rsp.status));
    EXPECT(env, ue_total == 1,
           "flash %lld cycles from X's report (%s): DATA_UE rose by %u with the later load, the error was "
           "neither poisoned in place nor taken by an abort",
           (long long)flash, committed ? "committed" : "aborted", ue_total);

    // Good data over the word for the next visit
    env.do_store(1, kTarget, 0x1234);
    fence(env);
  }
  env.per_cycle = nullptr;
  env.apb_write(reg::kCtrl, 0);
  printf("retime_scrub_commit_meet: %d of %d visits reported X at the predicted distance, %d commits\n", reached,
         rounds, commits);
  if (Log::get().stopped()) return;
  EXPECT(env, reached * 2 > rounds, "only %d of %d visits reported X at the predicted distance", reached, rounds);
  EXPECT(env, commits > 0 && commits < rounds, "%d of %d TXENDs committed, so the sweep missed the scrub", commits,
         rounds);
}

// =============================================================================
// Reset in the cycles around a scrub write-back
// =============================================================================
// Line R holds a single-bit error in word 3 and line X in word 3 as well,
// both dirty. The first visit measures X's report from R's. In each later
// visit the block is reset at a swept offset from X's predicted report, so
// that the reset falls into the scrubber's read, its decision, its action
// and the write-back slot. A load and a store are presented in the first
// cycle after reset and must be accepted there, and the word must then hold
// the store's value with no error counted.
STV_TEST(retime_scrub_reset) {
  constexpr int kFirst = -6;
  constexpr int kLast = 3;
  bring_up(env);

  IrqWatch irq;
  uint64_t at_r = 0;
  int64_t distance = 0;
  int offset = 0;
  uint64_t reset_at = 0;
  watch(env, irq, [&](uint64_t cycle) {
    if (at_r) return;
    at_r = cycle;
    if (distance) reset_at = uint64_t(int64_t(cycle) + distance + offset);
  });

  auto setup = [&](uint64_t value) -> bool {
    env.apb_write(reg::kCtrl, 0);
    env.apb_write(reg::kScrubInterval, kInterval);
    env.apb_write(reg::kIrqEnable, reg::kIrqCe | reg::kIrqUe);
    clear_irq(env, irq);
    if (!plant_single(env, kReference, value | 1) || !plant_single(env, kTarget, value)) return false;
    clear_irq(env, irq);
    at_r = 0;
    reset_at = 0;
    env.apb_write(reg::kCtrl, 1);
    return true;
  };

  if (!setup(0x4b00000000000000ull)) return;
  env.run_until([&] { return irq.rise != 0; }, kSweepLimit, "the scrubber to report R");
  if (!irq.rise) return;
  clear_irq(env, irq);
  env.run_until([&] { return irq.rise != 0; }, 400, "the scrubber to report X");
  if (!irq.rise) return;
  distance = int64_t(irq.rise) - int64_t(at_r);
  printf("retime_scrub_reset: X reported %lld cycles after R\n", (long long)distance);

  for (int at = kFirst; at <= kLast && !Log::get().stopped(); ++at) {
    offset = at;
    const uint64_t value = 0x4c00000000000000ull | uint64_t(at + 100) << 8;
    if (!setup(value)) return;
    env.run_until([&] { return irq.rise != 0; }, kSweepLimit, "the scrubber to report R");
    if (!irq.rise) return;
    env.run_until([&] { return reset_at && env.cycle() + 1 >= reset_at; }, 400, "the reset cycle");
    env.per_cycle = nullptr;

    // Reset, then a store and a load in its first cycle
    env.hold_reset(true);
    env.run(3);
    env.hold_reset(false);
    const uint64_t stored = 0x7700000000000000ull | uint64_t(at + 100) << 8;
    OpP store = env.core.store(1, kTarget, stored);
    OpP load = env.core.load(0, kReference);
    env.run(3);
    EXPECT(env, store->accepted && store->first_accept == env.first_cycle_after_reset(),
           "reset %d cycles from X's predicted report: the store was not accepted in the first cycle after reset",
           at);
    EXPECT(env, load->accepted && load->first_accept == env.first_cycle_after_reset(),
           "reset %d cycles from X's predicted report: the load was not accepted in the first cycle after reset",
           at);
    env.wait(load);
    env.wait(store);
    env.wait_idle();
    OpP check = env.do_load(0, kTarget);
    env.run(kSettle);
    OpP late = env.do_load(1, kTarget);
    const uint32_t ce = read(env, reg::cnt_err(reg::kDataCe));
    EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == stored && late->ld_rsp.status == LD_OK &&
                    late->ld_rsp.data == stored,
           "reset %d cycles from X's predicted report: the word loaded %s 0x%llx and %s 0x%llx, the store wrote "
           "0x%llx",
           at, status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data,
           status_name(late->ld_rsp.status), (unsigned long long)late->ld_rsp.data, (unsigned long long)stored);
    EXPECT(env, ce == 0, "reset %d cycles from X's predicted report: CNT_ERR_DATA_CE reads %u after reset", at, ce);
    watch(env, irq, [&](uint64_t cycle) {
      if (at_r) return;
      at_r = cycle;
      reset_at = uint64_t(int64_t(cycle) + distance + offset);
    });
  }
  env.per_cycle = nullptr;
}
