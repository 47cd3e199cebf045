// =============================================================================
// model_signature_shared_upgrade.cpp : shared read and UPGRADE of a signature line
// =============================================================================
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x800f8000ull;

uint32_t signature_hits(Env& env) { return read(env, reg::kCntSigHit0); }

}  // namespace

// Thread 0 reads X in a transaction and gets it exclusive. Its reads of 24
// more lines of X's set evict X into the signature. B's RD_SHARED snoops the L1 with
// SNP_SHARED, which finds X only in the signature and must not abort. B must
// get GRANT_S, because the L1 stays recorded as a sharer. B's UPGRADE then
// snoops the L1 with SNP_INV, which must abort thread 0 with CONFLICT_EXT.
STV_TEST(model_signature_shared_upgrade) {
  bring_up(env);
  const uint64_t x = kBase;
  const uint64_t line_x = line_of(x);
  int grants_b = 0;
  bool exclusive_b = true;
  int l1_grant_exclusive = -1;
  env.home.on_grant = [&](uint64_t, int agent, uint64_t line, bool exclusive) {
    if (line != line_x) return;
    if (agent == kL1) l1_grant_exclusive = int(exclusive);
    if (agent == kPhantomB) {
      ++grants_b;
      exclusive_b = exclusive;
    }
  };
  std::vector<int> answers;
  env.home.on_snoop_answered = [&](uint64_t c, const FabSnp& snp, int op) {
    env.ref.snoop_answered(c, snp, op);
    if (snp.line == line_x) answers.push_back(op);
  };

  // Read exclusive, then evicted into the signature
  env.do_tx(0, OP_TXBEGIN);
  env.do_load(0, x);
  EXPECT(env, l1_grant_exclusive == 1, "the read of X was not granted exclusive");
  for (int k = 1; k <= 3 * kWays; ++k) env.do_load(0, x + kSetStride * uint64_t(k));
  uint32_t hits_before = signature_hits(env);

  // B reads X
  env.home.agent_request(kPhantomB, REQ_RD_SHARED, line_x, env.cycle());
  env.run_until([&] { return grants_b == 1; }, 2000, "B's grant");
  env.run(100);
  EXPECT(env, !env.ref.thread(0).doomed, "SNP_SHARED of a line in the signature aborted the reader");
  EXPECT(env, grants_b == 1 && !exclusive_b, "B's RD_SHARED was granted %s, GRANT_S expected",
         exclusive_b ? "exclusive" : "shared");
  EXPECT(env, answers.size() == 1 && answers[0] == SRSP_ACK, "the SNP_SHARED of X got %zu answers, first %d",
         answers.size(), answers.empty() ? -1 : answers[0]);

  // B's UPGRADE
  env.home.agent_request(kPhantomB, REQ_UPGRADE, line_x, env.cycle());
  env.run_until([&] { return env.ref.thread(0).doomed; }, 2000, "the abort of thread 0");
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.cause == CAUSE_CONFLICT_EXT,
         "TXEND after B's UPGRADE answered %d cause %s", end->tx_rsp.status, cause_name(end->tx_rsp.cause));
  EXPECT(env, answers.size() == 2 && answers[1] == SRSP_ACK, "the SNP_INV of X was answered %d",
         answers.size() >= 2 ? answers[1] : -1);
  EXPECT(env, signature_hits(env) == hits_before + 1, "CNT_SIG_HIT0 rose by %u, one signature abort expected",
         signature_hits(env) - hits_before);
  env.wait_idle();
  env.home.on_grant = nullptr;
  env.home.on_snoop_answered = [&env](uint64_t c, const FabSnp& s, int a) { env.ref.snoop_answered(c, s, a); };
  env.do_load(1, x);
}
