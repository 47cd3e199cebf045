// =============================================================================
// retime_review_vb.cpp : snoop against a committing victim buffer drain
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
        printf("retime_review_vb_drain_snoop: line %d, snoop %d cycles from TXEND: %s, answer %d with 0x%llx\n",
               target, offset, end->tx_rsp.status == TX_OK ? "committed" : "aborted", answer.answer,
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
