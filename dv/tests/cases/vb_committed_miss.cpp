// =============================================================================
// vb_committed_miss.cpp : misses on committed victim buffer lines
// =============================================================================
#include <vector>

#include "env.h"

using namespace stv;

namespace {

constexpr uint64_t kBase = 0x800a0000ull;
constexpr uint64_t kStride = uint64_t(kSets) * kLineBytes;
constexpr int kLines = kWays + 8;

void bring_up(Env& env) {
  env.reset(8);
  env.run(40);
}

uint64_t value_of(int i) { return 0x5a5a000000000000ull | uint64_t(i + 1); }

}  // namespace

// =============================================================================
// Drain held back by an older writeback
// =============================================================================
// Line 0 of the set is dirty before the transaction, so its first tracked
// store leaves a clean copy in the writeback buffer, and the home node holds
// that copy for about 3,000 cycles. The transaction then writes 15 more lines
// of the set, and 8 of its lines move to the victim buffer, line 0 first
// because it is the oldest. After the commit the drain of line 0 waits for the
// copy, and the committed lines behind it stay in the victim buffer. Both
// threads then load every line, and the loads of lines in the victim buffer
// miss. Each such miss must wait for its line's writeback and return the
// committed value.
STV_TEST(vb_committed_miss) {
  bring_up(env);
  const int latency_min = env.home.config().latency_min;
  const int latency_max = env.home.config().latency_max;
  auto addr_of = [](int i) { return kBase + kStride * uint64_t(i); };

  // Fabric order per line, watched at the L1 request port
  bool armed = false;
  uint64_t copy_sent = 0;
  std::vector<uint64_t> written_back(kLines, 0);
  std::vector<uint64_t> read(kLines, 0);
  env.per_cycle = [&](uint64_t c) {
    if (!env.out_.req_valid || env.out_.req.resend) return;
    const FabReq& q = env.out_.req;
    if (q.line == line_of(addr_of(0)) && q.op == REQ_WB_KEEP_EXCL && !copy_sent) copy_sent = c;
    if (!armed) return;
    for (int i = 0; i < kLines; ++i) {
      if (q.line != line_of(addr_of(i))) continue;
      if (q.op == REQ_WB_FULL && !written_back[i]) written_back[i] = c;
      if ((q.op == REQ_RD_SHARED || q.op == REQ_RD_UNIQUE || q.op == REQ_UPGRADE) && !read[i]) read[i] = c;
    }
  };

  // Line 0 dirty and out of the store queue
  env.do_store(0, addr_of(0), 0x0101);
  env.do_tx(0, OP_TXBEGIN);
  env.do_tx(0, OP_TXEND);
  env.wait_idle();

  // The copy of line 0 is held by a slow home node, the rest runs fast
  env.home.config().latency_min = 6000;
  env.home.config().latency_max = 6000;
  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, addr_of(0), value_of(0));
  env.run_until([&] { return copy_sent != 0; }, 400, "the clean copy of line 0");
  env.run(4);
  env.home.config().latency_min = 6;
  env.home.config().latency_max = 12;
  const uint64_t held_until = copy_sent + 3000;

  for (int i = 1; i < kLines; ++i) env.do_store(0, addr_of(i), value_of(i));
  env.do_tx(0, OP_TXSTAT);
  EXPECT(env, !env.ref.thread(0).doomed, "the owner was aborted while its lines moved to the victim buffer");

  OpP e = env.do_tx(0, OP_TXEND);
  EXPECT(env, e->tx_rsp.status == TX_OK, "TXEND status %d cause %s", e->tx_rsp.status, cause_name(e->tx_rsp.cause));
  armed = true;
  env.run(20);
  const uint64_t issued = env.cycle();
  EXPECT(env, issued + 500 < held_until, "the commit came in cycle %llu, too late for the hold of the copy",
         (unsigned long long)issued);
  std::vector<uint64_t> early_wb(written_back);

  std::vector<OpP> loads;
  for (int i = 0; i < kLines; ++i) loads.push_back(env.core.load(i & 1, addr_of(i)));
  for (const OpP& op : loads) env.wait(op);

  int held = 0;
  for (int i = 0; i < kLines; ++i) {
    const OpP& op = loads[size_t(i)];
    EXPECT(env, op->ld_rsp.status == LD_OK && op->ld_rsp.data == value_of(i),
           "thread %d load of line %d returned %s 0x%llx, 0x%llx expected", i & 1, i, status_name(op->ld_rsp.status),
           (unsigned long long)op->ld_rsp.data, (unsigned long long)value_of(i));
    if (!read[size_t(i)]) continue;
    EXPECT(env, written_back[size_t(i)] && written_back[size_t(i)] < read[size_t(i)],
           "line %d was read in cycle %llu and written back in cycle %llu", i, (unsigned long long)read[size_t(i)],
           (unsigned long long)written_back[size_t(i)]);
    if (!early_wb[size_t(i)]) ++held;
  }
  EXPECT(env, held > 0, "no committed line was still in the victim buffer when the loads missed");

  env.wait_idle();
  env.per_cycle = nullptr;
  env.home.config().latency_min = latency_min;
  env.home.config().latency_max = latency_max;
}
