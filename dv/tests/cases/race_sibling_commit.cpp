// =============================================================================
// race_sibling_commit.cpp : sibling conflicts swept across a commit
// =============================================================================
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80e00000ull;

}  // namespace

// Thread 0 has read line X and written line Z when the sibling's plain store
// to X, or its load of Z, is accepted from 12 cycles before to 12 cycles
// after thread 0's TXEND. The order is free. An abort carries CONFLICT_SIB at
// the line met, a load of Z returns the old word or the committed one, and a
// conflict decided after the commit is dropped, so thread 0's next
// transaction, which touches neither line, must commit (section 8, a conflict
// and the end of the transaction it names).
STV_TEST(race_sibling_commit) {
  bring_up(env);
  Tally tally;
  int index = 0;
  for (bool store : {true, false})
    for (int offset = -kRaceReach; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index) {
      const uint64_t x = kBase + 4 * kLineBytes * uint64_t(index);
      const uint64_t z = x + kLineBytes;
      const uint64_t other = x + 2 * kLineBytes;
      const uint64_t written = 0x51b0000000000000ull | (uint64_t(index) << 8);
      env.do_load(1, x);
      env.do_load(1, z);
      env.do_load(1, other);
      settle(env);
      const uint64_t old_z = env.serial.committed(z);

      env.do_tx(0, OP_TXBEGIN);
      env.do_load(0, x);
      env.do_store(0, z, written);
      env.do_tx(0, OP_TXSTAT);

      OpP end, access;
      place(
          env, offset, [&] { end = env.core.txop(0, OP_TXEND); },
          [&] { access = store ? env.core.store(1, x, 0x5e0000 + uint64_t(index)) : env.core.load(1, z); });
      env.wait(end);
      env.wait(access);
      const int measured = int(long(access->first_accept) - long(end->accept_cycle));
      char what[160];
      snprintf(what, sizeof what, "round %d (sibling %s %d cycles after TXEND)", index,
               store ? "store to the read line" : "load of the written line", measured);

      const TxRsp& rsp = end->tx_rsp;
      const bool committed = rsp.status == TX_OK;
      tally.add(measured, committed ? "TXEND OK" : "TXEND ABORTED");
      if (!committed)
        EXPECT(env, rsp.depth == 0 && rsp.cause == CAUSE_CONFLICT_SIB && rsp.conflict_valid &&
                        rsp.conflict_addr == (store ? x : z),
               "%s: TXEND ABORTED at depth %d cause %s conflict %d at 0x%llx", what, rsp.depth,
               cause_name(rsp.cause), int(rsp.conflict_valid), (unsigned long long)rsp.conflict_addr);
      if (!store && access->ld_rsp.status == LD_OK)
        EXPECT(env, access->ld_rsp.data == old_z || (committed && access->ld_rsp.data == written),
               "%s: TXEND %s, the sibling read 0x%llx from the written word, 0x%llx before the transaction", what,
               committed ? "OK" : "ABORTED", (unsigned long long)access->ld_rsp.data, (unsigned long long)old_z);

      // The next transaction touches neither line
      env.do_tx(0, OP_TXBEGIN);
      env.do_load(0, other);
      env.do_store(0, other + 8, written + 1);
      OpP next = env.do_tx(0, OP_TXEND);
      EXPECT(env, next->done && next->tx_rsp.status == TX_OK, "%s: the next transaction returned %d cause %s", what,
             next->tx_rsp.status, cause_name(next->tx_rsp.cause));
      env.wait_idle();
      memory_matches(env, x, 1, what);
      memory_matches(env, z, 1, what);
      memory_matches(env, other, 2, what);
    }
  tally.print("race_sibling_commit");
}
