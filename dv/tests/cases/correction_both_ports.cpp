// =============================================================================
// correction_both_ports.cpp : uncorrectable word read by both load ports
// =============================================================================
#include <cstdio>

#include "case_tools.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80f10000ull;
constexpr int kFlip0 = 14;
constexpr int kFlip1 = 41;
constexpr uint64_t kWait = 4000;

}  // namespace

// A clean line is installed with two flipped data bits in word 0 (positions
// 14 and 41), taken by the install of a load of word 3. Thread 0 then loads
// word 0 on port 0 and thread 1 loads it on port 1, both in one cycle. Both
// ports find the uncorrectable word of a clean line and hold in the same
// cycle, and only one of them may invalidate the line. Both loads must end
// with LD_OK after the refetch, and a later load of word 0 must hit.
STV_TEST(correction_both_ports_invalidate) {
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  env.ref.provoked.ecc = true;

  for (int round = 0; round < 4 && !Log::get().stopped(); ++round) {
    const uint64_t line = kBase + 2 * kLineBytes * uint64_t(round);

    if (!arm(env, reg::kInjData, 3, kFlip0, kFlip1)) return;
    env.do_load(0, line + 8 * 3);
    if (!injected(env)) return;
    env.wait_idle();

    const uint64_t start = env.cycle() + 4 + uint64_t(round);
    OpP first = env.core.load(0, line, SIZE_8, 0);
    first->not_before = start;
    OpP second = env.core.load(1, line, SIZE_8, 1);
    second->not_before = start;
    env.run_until([&] { return first->done && second->done; }, kWait, "the loads on both ports");
    if (!first->done || !second->done) return;

    printf("correction_both_ports_invalidate: round %d, accepted in cycles %llu and %llu, answered %s and %s after "
           "%d and %d replays\n",
           round, (unsigned long long)first->first_accept,
           (unsigned long long)second->first_accept, status_name(first->ld_rsp.status),
           status_name(second->ld_rsp.status), first->replays, second->replays);
    EXPECT(env, first->first_accept == second->first_accept,
           "round %d: the loads were accepted in cycles %llu and %llu, one cycle expected", round,
           (unsigned long long)first->first_accept, (unsigned long long)second->first_accept);
    EXPECT(env, first->ld_rsp.status == LD_OK && second->ld_rsp.status == LD_OK,
           "round %d: the loads ended with %s and %s, LD_OK expected after the refetch", round,
           status_name(first->ld_rsp.status), status_name(second->ld_rsp.status));

    env.wait_idle();
    OpP again = env.do_load(0, line);
    EXPECT(env, again->ld_rsp.status == LD_OK && again->done_cycle == again->accept_cycle + 3,
           "round %d: a later load of word 0 returned %s after %llu cycles, a hit in 3 expected", round,
           status_name(again->ld_rsp.status), (unsigned long long)(again->done_cycle - again->accept_cycle));
  }
}
