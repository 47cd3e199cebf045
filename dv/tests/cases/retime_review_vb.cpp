// =============================================================================
// retime_review_vb.cpp : victim buffer drains against snoops and evictions
// =============================================================================
#include <cstdio>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80f00000ull;
constexpr int kLines = kWays + 4;
constexpr int kFirstOffset = 0;
constexpr int kLastOffset = 14;

uint64_t value_of(int round, int i) { return 0x6d00000000000000ull | uint64_t(round) << 16 | uint64_t(i); }

}  // namespace

// =============================================================================
// Snoop of a victim line around the commit that drains it
// =============================================================================
// Thread 0 writes 12 lines of one set in a transaction, so at least four of
// its written lines move to the victim buffer. TXEND follows, and the
// committed entries drain through the writeback buffer. The home node sends
// SNP_INV of the first or the second line written a swept 0 to 14 cycles
// after TXEND is accepted, so that it meets the commit, the drain's move
// into the writeback buffer and the writeback itself. An answer with data
// must carry the value that the serial order gives the line, which is the
// stored value if the transaction committed and the old one if the snoop
// aborted it, and once every line of the set is snooped out memory must hold
// its committed value.
STV_TEST(retime_review_vb_drain_snoop) {
  bring_up(env);
  PortWatch watch(env);
  int round = 0;
  int committed = 0;

  for (int target = 0; target < 2; ++target) {
    for (int offset = kFirstOffset; offset <= kLastOffset && !Log::get().stopped(); ++offset) {
      const uint64_t set_base = kBase + kLineBytes * uint64_t(round % 64);
      auto addr_of = [&](int i) { return set_base + kWayStride * uint64_t(i); };
      ++round;

      env.do_tx(0, OP_TXBEGIN);
      for (int i = 0; i < kLines; ++i) env.do_store(0, addr_of(i), value_of(round, i));
      for (int i = kLines - 2; i < kLines; ++i) env.do_load(0, addr_of(i));
      env.wait_idle();
      const uint64_t snooped = line_of(addr_of(target));
      OpP end = env.core.txop(0, OP_TXEND);
      bool sent = false;
      env.run_until(
          [&] {
            if (!sent && end->accepted && int64_t(env.cycle()) >= int64_t(end->accept_cycle) + offset) {
              env.home.send_snoop_to_l1(SNP_INV, snooped, env.cycle());
              sent = true;
            }
            return sent && end->done && watch.snoop(snooped).answered != 0;
          },
          6000, "the commit and the snoop");
      env.wait_idle();

      const PortWatch::Snoop& answer = watch.snoop(snooped);
      const uint64_t want = env.serial.committed(addr_of(target));
      committed += end->tx_rsp.status == TX_OK;
      if (env.opt.verbose || offset == 0)
        printf("retime_review_vb_drain_snoop: line %d, snoop %d cycles from TXEND: %s %d cycles after TXEND, answer %d "
               "with 0x%llx\n",
               target, offset, end->tx_rsp.status == TX_OK ? "committed" : "aborted",
               int(end->done_cycle - end->accept_cycle), answer.answer,
               (unsigned long long)answer.data.word[0]);
      EXPECT(env, answer.answer != SRSP_ACK_DATA || answer.data.word[0] == want,
             "line %d, snoop %d cycles from TXEND: the snoop data carried 0x%llx, 0x%llx in the serial order", target,
             offset, (unsigned long long)answer.data.word[0], (unsigned long long)want);

      for (int i = 0; i < kLines; ++i) {
        env.home.send_snoop_to_l1(SNP_INV, line_of(addr_of(i)), env.cycle());
        env.wait_idle(10000);
        const uint64_t expect = env.serial.committed(addr_of(i));
        const LineData& held = env.home.memory(line_of(addr_of(i)));
        EXPECT(env, held.poison == 0 && held.word[0] == expect,
               "line %d, snoop %d cycles from TXEND: memory of line %d holds 0x%llx, 0x%llx committed", target,
               offset, i, (unsigned long long)held.word[0], (unsigned long long)expect);
      }
    }
  }
  printf("retime_review_vb_drain_snoop: %d of %d transactions committed\n", committed, round);
}

// =============================================================================
// Victim buffer filled while committed entries drain
// =============================================================================
// Thread 0 writes 40 lines of one set in a transaction, so 32 of them fill
// the victim buffer, and it must commit. Thread 1 then begins a transaction
// at once and writes 40 lines of another set, so its evictions meet the
// drain of thread 0's committed entries and must wait for free entries
// rather than abort. The home node snoops the first line of thread 0 a swept
// 0 to 12 cycles after the commit point (the cycle of the TXEND response),
// while the committed entries move to the writeback buffer. Both
// transactions must commit, the snoop data and memory must hold the
// committed values, and a last transaction that writes 41 lines of one set
// must abort with CAPACITY.
STV_TEST(retime_review_vb_fill) {
  bring_up(env);
  PortWatch watch(env);
  constexpr int kFull = kWays + 32;
  int round = 0;
  int causes[2] = {CAUSE_NONE, CAUSE_NONE};
  auto previous = env.core.on_abort;
  env.core.on_abort = [&, previous](uint64_t cycle, const AbortNote& note) {
    if (previous) previous(cycle, note);
    causes[note.thread & 1] = note.cause;
  };

  for (int offset = 0; offset <= 12 && !Log::get().stopped(); offset += 3) {
    const uint64_t first_set = kBase + 0x10000 + kLineBytes * uint64_t(2 * round);
    const uint64_t second_set = first_set + kLineBytes;
    auto addr_of = [&](uint64_t set_base, int i) { return set_base + kWayStride * uint64_t(i); };
    ++round;
    causes[0] = causes[1] = CAUSE_NONE;

    env.do_tx(0, OP_TXBEGIN);
    for (int i = 0; i < kFull; ++i) env.do_store(0, addr_of(first_set, i), value_of(round, i));
    env.wait_idle();
    OpP end = env.core.txop(0, OP_TXEND);
    OpP begin = env.core.txop(1, OP_TXBEGIN);
    for (int i = 0; i < kFull; ++i) env.core.store(1, addr_of(second_set, i), value_of(round, 0x100 + i));
    OpP second_end = env.core.txop(1, OP_TXEND);
    const uint64_t snooped = line_of(addr_of(first_set, 0));
    bool sent = false;
    env.run_until(
        [&] {
          if (!sent && end->done && env.cycle() >= end->done_cycle + uint64_t(offset)) {
            env.home.send_snoop_to_l1(SNP_INV, snooped, env.cycle());
            sent = true;
          }
          return sent && second_end->done;
        },
        20000, "both transactions");
    env.wait_idle();

    const PortWatch::Snoop& answer = watch.snoop(snooped);
    const uint64_t want = env.serial.committed(addr_of(first_set, 0));
    if (env.opt.verbose || offset == 0)
      printf("retime_review_vb_fill: snoop %d cycles from the commit (accepted %llu, answered %llu, snoop sent %llu): "
             "thread 0 %s, thread 1 %s (cause %s), answer %d\n",
             offset, (unsigned long long)end->accept_cycle, (unsigned long long)end->done_cycle,
             (unsigned long long)answer.sent, end->tx_rsp.status == TX_OK ? "committed" : "aborted",
             second_end->tx_rsp.status == TX_OK ? "committed" : "aborted", cause_name(causes[1]), answer.answer);
    EXPECT(env, end->tx_rsp.status == TX_OK && begin->done && second_end->tx_rsp.status == TX_OK,
           "snoop %d cycles from the commit: thread 0 ended with %d (cause %s), thread 1 with %d (cause %s)", offset,
           end->tx_rsp.status, cause_name(causes[0]), second_end->tx_rsp.status, cause_name(causes[1]));
    EXPECT(env, answer.answer != SRSP_ACK_DATA || answer.data.word[0] == want,
           "snoop %d cycles from the commit: the snoop data carried 0x%llx, 0x%llx committed", offset,
           (unsigned long long)answer.data.word[0], (unsigned long long)want);
    for (uint64_t set_base : {first_set, second_set}) {
      for (int i = 0; i < 4; ++i) {
        const uint64_t addr = addr_of(set_base, i);
        env.home.send_snoop_to_l1(SNP_INV, line_of(addr), env.cycle());
        env.wait_idle(10000);
        const LineData& held = env.home.memory(line_of(addr));
        EXPECT(env, held.poison == 0 && held.word[0] == env.serial.committed(addr),
               "snoop %d cycles from the commit: memory of line 0x%llx holds 0x%llx, 0x%llx committed", offset,
               (unsigned long long)line_of(addr), (unsigned long long)held.word[0],
               (unsigned long long)env.serial.committed(addr));
      }
    }
  }

  // One line more than the ways and the victim buffer hold
  const uint64_t over_set = kBase + 0x20000;
  causes[0] = CAUSE_NONE;
  env.do_tx(0, OP_TXBEGIN);
  for (int i = 0; i <= kFull; ++i) env.do_store(0, over_set + kWayStride * uint64_t(i), value_of(0x40, i));
  OpP over = env.do_tx(0, OP_TXEND);
  env.wait_idle();
  printf("retime_review_vb_fill: %d lines of one set: %s, cause %s\n", kFull + 1,
         over->tx_rsp.status == TX_OK ? "committed" : "aborted", cause_name(causes[0]));
  EXPECT(env, over->tx_rsp.status == TX_ABORTED && causes[0] == CAUSE_CAPACITY,
         "%d written lines of one set ended with %d and cause %s, CAPACITY expected", kFull + 1, over->tx_rsp.status,
         cause_name(causes[0]));
  env.core.on_abort = previous;
}
