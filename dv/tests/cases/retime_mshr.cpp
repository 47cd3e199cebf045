// =============================================================================
// retime_mshr.cpp : poisoned fill events against an abort
// =============================================================================
#include <cstdio>

#include "case_tools.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80f80000ull;
constexpr uint64_t kOtherBase = 0x80fc0000ull;
constexpr int kLatency = 24;
constexpr int kFirst = -12;
constexpr int kLast = 3;
constexpr uint64_t kSettle = 40;

int poisoned_words(const FabRdat& rdat) { return __builtin_popcount(unsigned(rdat.data.poison) & 0xfu); }

}  // namespace

// Thread 0 runs a transaction whose tracked load misses, and every word of
// the fill arrives poisoned, so the install aborts the thread with ECC and
// counts DATA_POISON. The home node answers after a fixed latency, and the
// first round measures the abort note from the load's acceptance. The
// transaction has also read line B, and in each later round the home node
// snoops B with SNP_INV in a swept cycle from that note, so that the
// snoop's abort meets the install's abort and its registered events. The
// words are counted as they are written into the banks, which can follow
// the note, so the counter is read once the install has had time to finish.
// DATA_POISON must rise by exactly the number of poisoned words on RDAT,
// the error log must stay empty, and the transaction ends with one note
// whose cause is ECC or CONFLICT_EXT.
STV_TEST(retime_poison_fill_abort) {
  bring_up(env);
  env.ref.provoked.poison = true;
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.home.config().beat_swap = 0.0;

  int sent = 0;
  int notes = 0;
  int last_cause = CAUSE_NONE;
  uint64_t note_cycle = 0;
  env.per_cycle = [&](uint64_t) {
    if (env.in_.rdat_valid) sent += poisoned_words(env.in_.rdat);
  };
  auto previous = env.core.on_abort;
  env.core.on_abort = [&, previous](uint64_t cycle, const AbortNote& note) {
    if (previous) previous(cycle, note);
    if (note.thread != 0) return;
    ++notes;
    last_cause = note.cause;
    note_cycle = cycle;
  };

  int64_t measured = 0;
  int snoop_wins = 0;
  for (int round = 0; round <= kLast - kFirst + 1 && !Log::get().stopped(); ++round) {
    const bool sweep = round > 0;
    const int offset = kFirst + round - 1;
    const uint64_t line = kBase + kLineBytes * uint64_t(round);
    const uint32_t poison0 = read(env, reg::cnt_err(reg::kDataPoison));
    env.apb_write(reg::kErrStatus, 1);
    env.wait_idle();
    sent = 0;
    notes = 0;
    last_cause = CAUSE_NONE;

    const uint64_t other = kOtherBase + kLineBytes * uint64_t(round);
    env.do_load(1, other);
    env.wait_idle();
    env.do_tx(0, OP_TXBEGIN);
    env.do_load(0, other);
    env.home.config().poison_fill = 1.0;
    OpP load = env.core.load(0, line + 16);
    env.run_until([&] { return load->accepted; }, 200, "the tracked load");
    const uint64_t snoop_at = uint64_t(int64_t(load->accept_cycle) + measured + offset);
    bool snooped = !sweep;
    env.run_until(
        [&] {
          if (!snooped && env.cycle() >= snoop_at) {
            env.home.send_snoop_to_l1(SNP_INV, line_of(other), env.cycle());
            snooped = true;
          }
          return load->done && snooped;
        },
        2000, "the load and the snoop");
    env.home.config().poison_fill = 0.0;
    OpP end = env.do_tx(0, OP_TXEND);
    env.wait_idle();
    env.run(kSettle);
    if (!sweep) {
      measured = int64_t(note_cycle) - int64_t(load->accept_cycle);
      printf("retime_poison_fill_abort: note %lld cycles after the load, %d poisoned words sent\n",
             (long long)measured, sent);
      EXPECT(env, notes == 1 && last_cause == CAUSE_ECC, "the poisoned fill gave %d notes, the last with cause %s",
             notes, cause_name(last_cause));
    } else {
      snoop_wins += last_cause == CAUSE_CONFLICT_EXT;
      if (env.opt.verbose)
        printf("retime_poison_fill_abort: snoop %d cycles from the note: cause %s, load %s\n", offset,
               cause_name(last_cause), status_name(load->ld_rsp.status));
      EXPECT(env, notes == 1 && (last_cause == CAUSE_ECC || last_cause == CAUSE_CONFLICT_EXT),
             "snoop %d cycles from the note: %d notes, the last with cause %s", offset, notes,
             cause_name(last_cause));
    }
    const uint32_t counted = read(env, reg::cnt_err(reg::kDataPoison)) - poison0;
    const uint32_t status = read(env, reg::kErrStatus);
    EXPECT(env, sent > 0 && counted == uint32_t(sent),
           "round %d: DATA_POISON rose by %u for %d poisoned words on RDAT", round, counted, sent);
    EXPECT(env, (status & 1) == 0, "round %d: the poisoned fill was captured in the error log (ERR_STATUS 0x%08x)",
           round, status);
    EXPECT(env, end->tx_rsp.status == TX_ABORTED, "round %d: the transaction ended with status %d", round,
           end->tx_rsp.status);
  }
  env.per_cycle = nullptr;
  env.core.on_abort = previous;
  printf("retime_poison_fill_abort: the snoop's abort won %d of %d rounds\n", snoop_wins, kLast - kFirst + 1);
}
