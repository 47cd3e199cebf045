// =============================================================================
// model_copy_superseded_snoop.cpp : snoop after a superseded clean copy
// =============================================================================
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x800fc000ull;
constexpr uint64_t kTimeout = 30000;

}  // namespace

// X is modified in the L1. A transaction stores X, so its clean copy leaves
// as WB_KEEP_EXCL, which is kept in the fabric, and the transaction commits.
// B's RD_SHARED takes the committed line by SNP_SHARED. Loads of X's set then
// drop the shared X silently, and C's RD_UNIQUE sends SNP_INV while the copy
// is still in flight. The copy holds the pre-transaction value, so the snoop
// must not return it. Memory and C's grant must hold the committed value, and
// the late WB_KEEP_EXCL must change nothing.
STV_TEST(model_copy_superseded_snoop) {
  bring_up(env);
  set_timeout(env, kTimeout);
  FabricLog log(env);
  const uint64_t x = kBase;
  const uint64_t line_x = line_of(x);

  std::vector<std::pair<int, uint64_t>> snoop_data;  // (answer, word 0 sent)
  int snoop_id = -1;
  int snoop_answer = -1;
  env.per_cycle = [&](uint64_t c) {
    log.sample(c);
    if (env.in_.snp_valid && env.in_.snp.line == line_x && env.in_.snp.op == SNP_INV) snoop_id = env.in_.snp.id;
    if (env.out_.srsp_valid && env.out_.srsp.id == snoop_id) snoop_answer = env.out_.srsp.op;
    if (env.out_.wdat_valid && env.out_.wdat.snoop && env.out_.wdat.id == snoop_id && env.out_.wdat.beat == 0)
      snoop_data.push_back({snoop_answer, env.out_.wdat.data.word[0]});
  };

  // X modified, then a transaction stores it
  env.do_store(0, x, 0x0a11);
  env.wait_idle();
  env.home.hold_request = [line_x](const FabReq& q) { return q.op == REQ_WB_KEEP_EXCL && q.line == line_x; };
  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, x, 0x0c0e);
  env.run_until([&] { return log.count(REQ_WB_KEEP_EXCL, line_x) == 1; }, 2000, "the clean copy of X");
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "the transaction on X answered %d", end->tx_rsp.status);
  const int copy_id = log.last(REQ_WB_KEEP_EXCL, line_x)->req.id;

  // B reads X, the L1 drops its shared copy
  env.home.agent_request(kPhantomB, REQ_RD_SHARED, line_x, env.cycle());
  env.run_until([&] { return env.home.memory(line_x).word[0] == 0x0c0e; }, 2000, "the committed X to reach memory");
  std::vector<OpP> evict;
  for (int k = 1; k <= 2 * kWays; ++k) evict.push_back(env.core.load(1, x + kSetStride * uint64_t(k)));
  for (auto& op : evict) env.wait(op);

  // C's RD_UNIQUE while the copy is still in the fabric
  EXPECT(env, env.home.held_requests(copy_id) >= 1, "the clean copy of X left the fabric before the snoop");
  env.home.agent_request(kPhantomC, REQ_RD_UNIQUE, line_x, env.cycle());
  env.run_until([&] { return snoop_answer >= 0; }, 2000, "the answer to SNP_INV");
  env.run(200);
  const uint64_t after_snoop = env.home.memory(line_x).word[0];
  const uint64_t committed = env.serial.committed(x);

  // Late copy
  env.home.hold_request = nullptr;
  env.home.release_requests(copy_id);
  env.wait_idle();
  env.per_cycle = nullptr;
  const uint64_t after_copy = env.home.memory(line_x).word[0];
  printf("model_copy_superseded_snoop: SNP_INV answered %d with %zu data transfers, memory 0x%llx after the snoop "
         "and 0x%llx after the copy, committed 0x%llx\n",
         snoop_answer, snoop_data.size(), (unsigned long long)after_snoop, (unsigned long long)after_copy,
         (unsigned long long)committed);
  EXPECT(env, snoop_answer == SRSP_ACK || snoop_answer == SRSP_ACK_DATA, "SNP_INV of X answered %d", snoop_answer);
  for (const auto& d : snoop_data)
    EXPECT(env, d.second == committed, "SNP_INV of X returned 0x%llx from the copy, the committed value is 0x%llx",
           (unsigned long long)d.second, (unsigned long long)committed);
  EXPECT(env, after_snoop == committed, "memory holds 0x%llx after C's RD_UNIQUE, the committed value is 0x%llx",
         (unsigned long long)after_snoop, (unsigned long long)committed);
  EXPECT(env, after_copy == committed, "the late WB_KEEP_EXCL left 0x%llx in memory, the committed value is 0x%llx",
         (unsigned long long)after_copy, (unsigned long long)committed);
  EXPECT(env, log.count(REQ_WB_KEEP_EXCL, line_x, 0, 1) == 0, "the clean copy was resent");
  env.do_load(1, x);
}
