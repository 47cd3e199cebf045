// =============================================================================
// txs_invalidate.cpp : read-set lines invalidated after an uncorrectable error
// =============================================================================
#include "case_tools.h"
#include "env.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80070000ull;

}  // namespace

// =============================================================================
// R bits of an invalidated clean line
// =============================================================================
// Thread 0 reads word 1 of a clean line in a transaction. A double-bit error
// sits in another word of the line, put there by the fill. An untracked load
// of thread 1 finds it, so the line is invalidated and fetched again without
// R. The R bit of thread 0 must have moved to its signature, and a SNP_INV of
// the line must abort thread 0 with CONFLICT_EXT.
STV_TEST(txs_invalidate) {
  bring_up(env);
  env.ref.provoked.ecc = true;
  const uint64_t line = kBase;
  const uint64_t read_word = line + 8;

  // One data bit and one check bit, so the syndrome never reads as poison
  if (!arm(env, reg::kInjData, 3, 5, 66)) return;
  OpP fill = env.do_load(1, read_word);
  if (!injected(env)) return;
  EXPECT(env, fill->ld_rsp.status == LD_OK, "filling load returned %s", status_name(fill->ld_rsp.status));

  env.do_tx(0, OP_TXBEGIN);
  OpP tracked = env.do_load(0, read_word);
  EXPECT(env, tracked->ld_rsp.status == LD_OK, "tracked load of word 1 returned %s",
         status_name(tracked->ld_rsp.status));
  if (Log::get().stopped()) return;

  // Untracked loads of the other words until one meets the error
  uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));
  uint32_t ue1 = ue0;
  for (int word = 0; word < 8 && ue1 == ue0 && !Log::get().stopped(); ++word) {
    if (word == 1) continue;
    OpP l = env.do_load(1, line + 8 * uint64_t(word));
    EXPECT(env, l->ld_rsp.status == LD_OK, "untracked load of word %d returned %s", word,
           status_name(l->ld_rsp.status));
    ue1 = read(env, reg::cnt_err(reg::kDataUe));
  }
  EXPECT(env, ue1 == ue0 + 1, "CNT_ERR_DATA_UE rose by %u after the untracked loads, 1 expected", ue1 - ue0);
  EXPECT(env, !env.ref.thread(0).doomed, "thread 0 aborted before the snoop");
  if (Log::get().stopped()) return;

  uint32_t hits0 = read(env, reg::kCntSigHit0);
  env.home.send_snoop_to_l1(SNP_INV, line_of(line), env.cycle());
  env.run_until([&] { return env.ref.thread(0).doomed; }, 400, "the CONFLICT_EXT abort of thread 0");
  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_ABORTED && e->tx_rsp.cause == CAUSE_CONFLICT_EXT,
         "snoop of a read line invalidated by an uncorrectable error: TXEND %d cause %s", e->tx_rsp.status,
         cause_name(e->tx_rsp.cause));
  uint32_t hits1 = read(env, reg::kCntSigHit0);
  EXPECT(env, hits1 == hits0 + 1, "CNT_SIG_HIT0 rose by %u after one abort found only in the signature",
         hits1 - hits0);
}
