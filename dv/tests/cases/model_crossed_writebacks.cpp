// =============================================================================
// model_crossed_writebacks.cpp : crossed reads of lines whose writebacks wait
// =============================================================================
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kSetP = 0x80100000ull;
constexpr uint64_t kSetQ = 0x80100040ull;
constexpr uint64_t kTimeout = 30000;

bool is_writeback(int op) { return op == REQ_WB_FULL || op == REQ_WB_KEEP_EXCL || op == REQ_WB_KEEP_SHARED; }

}  // namespace

// The L1 holds P modified and B holds Q modified, and each has a writeback
// in flight that the other's install waits for. The L1's writebacks are kept
// in the fabric until its writeback buffer is full, P among them, and the set
// of Q is full of dirty lines, so the install of Q needs a writeback entry.
// B is a cache with one writeback entry, so its install of P, and with it the
// end of P's busy period, waits for the COMP of its writeback of Q. The L1
// reads Q, B writes Q back while Q waits for the L1's COMP_ACK, and B reads P,
// whose snoop is answered from the writeback buffer. Then only the L1's
// writeback of P is released. Each writeback meets a busy line, so both must
// get COMP at once for the install of Q to complete while the other 15
// writebacks are still held. A home node that holds them leaves both sides
// waiting on each other.
STV_TEST(model_crossed_writebacks) {
  bring_up(env);
  set_timeout(env, kTimeout);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };
  env.home.single_writeback_entry(kPhantomB);
  const uint64_t p = kSetP;
  const uint64_t q = kSetQ;

  // Q's set full of dirty lines, Q owned by B
  for (int k = 1; k <= kWays; ++k) env.do_store(0, q + kSetStride * uint64_t(k), 0x9000 + uint64_t(k));
  env.home.agent_request(kPhantomB, REQ_RD_UNIQUE, line_of(q), env.cycle());
  env.wait_idle();

  // P modified, then dirty evictions of P's set fill the writeback buffer
  env.home.hold_request = [](const FabReq& r) { return is_writeback(r.op); };
  env.do_store(0, p, 0x5005);
  const uint64_t filled_from = env.cycle();
  std::vector<OpP> stores;
  for (int k = 1; k <= kWays + kWbEntries && !Log::get().stopped(); ++k)
    stores.push_back(env.core.store(1, p + kSetStride * uint64_t(k), 0x6000 + uint64_t(k)));
  env.run_until([&] { return log.count(REQ_WB_FULL, ~uint64_t(0), filled_from) >= kWbEntries; }, 8000,
                "the writeback buffer to fill");
  env.run(200);
  const int held = log.count(REQ_WB_FULL, ~uint64_t(0), filled_from);
  EXPECT(env, held == kWbEntries, "%d writebacks left the L1 with %d entries", held, kWbEntries);
  const SentReq* wb_p = log.last(REQ_WB_FULL, line_of(p));
  EXPECT(env, wb_p && wb_p->cycle >= filled_from, "P was not among the held writebacks");
  if (!wb_p) return;
  const int wb_p_id = wb_p->req.id;

  // The L1 reads Q and is granted, the install waits for an entry
  OpP read_q = env.core.load(0, q + 8);
  env.run_until([&] { return log.count(REQ_RD_SHARED, line_of(q), filled_from) == 1; }, 2000, "the L1's read of Q");
  const SentReq* rd_q = log.last(REQ_RD_SHARED, line_of(q));
  const int rd_q_id = rd_q ? rd_q->req.id : -1;
  const uint64_t rd_q_sent = rd_q ? rd_q->cycle : 0;
  env.run_until([&] { return !log.answers_of(rd_q_id, rd_q_sent).empty(); }, 2000, "the grant of Q to the L1");

  // B writes Q back while Q waits for the L1's COMP_ACK
  env.home.agent_writeback(kPhantomB, REQ_WB_FULL, line_of(q), env.home.memory(line_of(q)), env.cycle());

  // B reads P, its install waits for the COMP of Q
  std::vector<int> p_answers;
  env.home.on_snoop_answered = [&](uint64_t c, const FabSnp& snp, int op) {
    env.ref.snoop_answered(c, snp, op);
    if (snp.line == line_of(p)) p_answers.push_back(op);
  };
  env.home.agent_request(kPhantomB, REQ_RD_SHARED, line_of(p), env.cycle());
  env.run_until([&] { return !p_answers.empty(); }, 2000, "the snoop of P");
  env.run(300);
  EXPECT(env, !read_q->done, "the load of Q finished with the writeback buffer full");

  // Only the writeback of P reaches the home node
  env.home.hold_request = nullptr;
  const uint64_t released_at = env.cycle();
  const int released_p = env.home.release_requests(wb_p_id);
  EXPECT(env, released_p == 1, "%d requests were held on the id of P's writeback", released_p);
  env.run_until([&] { return read_q->done; }, 4000,
                "the load of Q with only P's writeback released (the two writebacks wait on each other's busy line)");
  const bool p_completed = !log.answers_of(wb_p_id, released_at).empty();
  EXPECT(env, p_completed, "the writeback of P, sent to a line busy for B, got no COMP");

  // The other writebacks
  int released = released_p;
  for (int id = kFabIdWbBase; id < kFabIdWbBase + kWbEntries; ++id) released += env.home.release_requests(id);
  for (auto& op : stores) env.wait(op, 4000);
  env.wait_idle(20000);
  env.home.on_snoop_answered = [&env](uint64_t c, const FabSnp& s, int a) { env.ref.snoop_answered(c, s, a); };
  env.per_cycle = nullptr;

  const uint32_t timeouts = read(env, reg::cnt_err(reg::kFabTimeoutClass));
  printf("model_crossed_writebacks: %d writebacks held and released, snoop of P answered %d, load of Q %s "
         "%llu cycles after P's writeback was released, %u fabric timeouts\n",
         released, p_answers.empty() ? -1 : p_answers[0], read_q->done ? status_name(read_q->ld_rsp.status) : "pending",
         (unsigned long long)(read_q->done ? read_q->done_cycle - released_at : 0), timeouts);
  EXPECT(env, p_answers.size() == 1 && p_answers[0] == SRSP_ACK_DATA,
         "the snoop of P, whose writeback was in flight, was answered %d", p_answers.empty() ? -1 : p_answers[0]);
  EXPECT(env, env.home.memory(line_of(p)).word[0] == env.serial.committed(p),
         "memory holds 0x%llx for P, 0x%llx expected", (unsigned long long)env.home.memory(line_of(p)).word[0],
         (unsigned long long)env.serial.committed(p));
  EXPECT(env, read_q->done && read_q->ld_rsp.status == LD_OK, "the load of Q never completed");
  EXPECT(env, timeouts == 0, "%u fabric timeouts", timeouts);
  EXPECT(env, env.home.idle(), "the home node is still busy: %s", env.home.describe_busy().c_str());
  env.do_load(1, p);
  for (int k = 1; k <= kWays; ++k) env.do_load(1, q + kSetStride * uint64_t(k));
}
