// =============================================================================
// soak_retry_late_original.cpp : RSP_RETRY on a resent miss, original late
// =============================================================================
#include <vector>

#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kTimeout = 100;
constexpr int kLatency = 20;
constexpr uint64_t kLineBase = 0x80f40000ull;
constexpr uint64_t kRetryWait = 32;

// Cycles from the RSP_RETRY the L1 takes to the arrival of the held original
const std::vector<int> kGaps = {2, 16, 31, 32, 40, 60};

const SentReq* resend_after(const FabricLog& log, uint64_t from) {
  for (const auto& r : log.reqs)
    if (r.req.op == REQ_RD_SHARED && r.req.resend && r.cycle >= from) return &r;
  return nullptr;
}

const SentReq* next_on(const FabricLog& log, int id, uint64_t after) {
  for (const auto& r : log.reqs)
    if (r.req.id == id && !r.req.resend && r.req.op != REQ_COMP_ACK && r.cycle > after) return &r;
  return nullptr;
}

}  // namespace

// A load miss is answered RSP_RETRY, and that answer is held past
// FAB_TIMEOUT, so the request is resent and takes the repeated RSP_RETRY. The
// held original is then delivered at each gap of the sweep, inside the bound
// of rule 12, and ends the rest of the id. The request must go out again as a
// new request with the generation of the answer taken, no earlier than 32
// cycles after that answer and only after the original has arrived, and the
// load must return its line's data. The seed-61 run of soak_mixed met this
// with the original arriving 1,240 cycles after the answer taken.
STV_TEST(soak_retry_late_original) {
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.home.config().beat_swap = 0.0;
  env.home.config().late_answer = 0.0;
  bring_up(env);
  set_timeout(env, kTimeout);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };

  int round = 0;
  for (int gap : kGaps) {
    if (Log::get().stopped()) break;
    const uint64_t addr = kLineBase + uint64_t(round++) * kLineBytes;
    const uint64_t start = env.cycle();

    // Original RSP_RETRY held, the repeat sent
    int id = -1;
    env.home.config().retry_l1 = 1.0;
    env.home.answer_rule = [&](int rid, int op, bool repeat) {
      if (id < 0 && op == REQ_RD_SHARED && !repeat) {
        id = rid;
        return int(ANSWER_HOLD);
      }
      return int(ANSWER_SEND);
    };
    OpP load = env.core.load(0, addr);
    env.run_until([&] { return resend_after(log, start) != nullptr; }, 3 * kTimeout, "the resend");
    const SentReq* resend_ptr = resend_after(log, start);
    if (!resend_ptr || id < 0) break;
    const SentReq resend = *resend_ptr;
    env.run_until([&] { return !log.answers_of(id, resend.cycle + 1).empty(); }, 2 * kTimeout,
                  "the repeated RSP_RETRY");
    const std::vector<SeenAnswer> taken_list = log.answers_of(id, resend.cycle + 1);
    if (taken_list.empty()) break;
    const SeenAnswer taken = taken_list.front();
    env.home.config().retry_l1 = 0.0;

    // Original delivered at the gap
    env.run_until([&] { return env.cycle() + 1 >= taken.cycle + uint64_t(gap); }, 2 * kTimeout, "the gap");
    EXPECT(env, env.home.release_answers(id, 1) == 1, "gap %d: no original answer was held for id %d", gap, id);
    env.wait(load, 4 * kTimeout);
    env.home.answer_rule = nullptr;

    // Arrival of the original and the next request on the id
    uint64_t original_at = 0;
    for (const auto& a : log.answers_of(id, taken.cycle + 1))
      if (a.gen != taken.gen && !original_at) original_at = a.cycle;
    const SentReq* next = next_on(log, id, resend.cycle);
    printf("soak_retry_late_original gap %d: id %d resent in cycle %llu, RSP_RETRY gen %d taken at +%llu, original at "
           "+%lld, next request gen %d at +%lld\n",
           gap, id, (unsigned long long)resend.cycle, taken.gen, (unsigned long long)(taken.cycle - resend.cycle),
           original_at ? (long long)(original_at - resend.cycle) : -1ll, next ? next->req.gen : -1,
           next ? (long long)(next->cycle - resend.cycle) : -1ll);
    EXPECT(env, taken.gen == resend.req.gen, "gap %d: id %d took an answer of generation %d, the repeat's expected",
           gap, id, taken.gen);
    EXPECT(env, original_at != 0 && original_at <= resend.cycle + kTimeout,
           "gap %d: the original answer of id %d did not arrive inside the bound", gap, id);
    EXPECT(env, next != nullptr, "gap %d: the load's request was never issued again", gap);
    if (next && original_at) {
      EXPECT(env, next->cycle >= taken.cycle + kRetryWait,
             "gap %d: id %d issued again %llu cycles after the RSP_RETRY it took, %llu expected", gap, id,
             (unsigned long long)(next->cycle - taken.cycle), (unsigned long long)kRetryWait);
      EXPECT(env, next->cycle > original_at, "gap %d: id %d issued again in cycle %llu while it rested, the original "
                                             "arrived in cycle %llu",
             gap, id, (unsigned long long)next->cycle, (unsigned long long)original_at);
      EXPECT(env, next->req.gen == taken.gen && next->req.line == line_of(addr),
             "gap %d: the request issued again carries generation %d and line 0x%llx", gap, next->req.gen,
             (unsigned long long)next->req.line);
    }
    EXPECT(env, load->done && load->ld_rsp.status == LD_OK, "gap %d: the load ended %s", gap,
           status_name(load->ld_rsp.status));
    env.wait_idle(4 * kTimeout);
  }
  env.per_cycle = nullptr;
  clear_rules(env);
}
