// =============================================================================
// retime_load.cpp : load correction write-back against a reset
// =============================================================================
#include <cstdio>

#include "case_tools.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80f60000ull;
constexpr int kWord = 5;
constexpr int kLastDelay = 9;
constexpr uint64_t kSettle = 40;

void fence(Env& env) {
  for (int t = 0; t < 2; ++t) {
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();
}

}  // namespace

// Word 5 of a dirty line holds a single-bit error, and thread 1 loads it on
// port 0, so its corrected word passes the correction stage, the register
// ahead of the encoder and the write-back slot. The block is reset a swept
// number of cycles after the load's acceptance, from the bank read to past
// the write-back. In the first cycle after reset thread 0 stores a new value
// to the word and thread 1 loads another line, and both must be accepted
// there. Every later load of the word must return the store's value, and no
// data error may be counted after reset.
STV_TEST(retime_load_fix_reset) {
  bring_up(env);
  for (int delay = 1; delay <= kLastDelay && !Log::get().stopped(); ++delay) {
    const uint64_t line = kBase + 2 * kLineBytes * uint64_t(delay);
    const uint64_t addr = line + 8 * kWord;
    const uint64_t planted = 0x2e00000000000000ull | uint64_t(delay) << 8;
    env.apb_write(reg::kCtrl, 0);
    env.do_store(0, addr, planted ^ 0xff00);
    fence(env);
    if (!arm(env, reg::kInjData, 1, 9, 9)) return;
    env.do_store(0, addr, planted);
    if (!injected(env)) return;
    fence(env);

    // The load, then the reset
    OpP load = env.core.load(1, addr, SIZE_8, 0);
    load->not_before = env.cycle() + 2;
    env.run_until([&] { return load->accepted; }, 200, "the load of the planted error");
    if (!load->accepted) return;
    env.run_until([&] { return env.cycle() >= load->accept_cycle + uint64_t(delay); }, 40, "the reset cycle");
    const bool answered = load->done;
    env.hold_reset(true);
    env.run(2);
    env.hold_reset(false);

    // The first cycle after reset
    const uint64_t stored = 0x7100000000000000ull | uint64_t(delay) << 8;
    OpP store = env.core.store(0, addr, stored);
    OpP other = env.core.load(1, line + kLineBytes);
    env.run(3);
    EXPECT(env, store->accepted && store->first_accept == env.first_cycle_after_reset(),
           "reset %d cycles after the load: the store was not accepted in the first cycle after reset", delay);
    EXPECT(env, other->accepted && other->first_accept == env.first_cycle_after_reset(),
           "reset %d cycles after the load: the load was not accepted in the first cycle after reset", delay);
    env.wait(store);
    env.wait(other);
    env.wait_idle();

    OpP check = env.do_load(1, addr);
    env.run(kSettle);
    OpP late = env.do_load(0, addr, SIZE_8, 1);
    const uint32_t ce = read(env, reg::cnt_err(reg::kDataCe));
    const uint32_t ue = read(env, reg::cnt_err(reg::kDataUe));
    if (env.opt.verbose || delay == 1)
      printf("retime_load_fix_reset: reset %d cycles after the load (%s), word loads 0x%llx, DATA_CE %u\n", delay,
             answered ? "answered" : "in flight", (unsigned long long)check->ld_rsp.data, ce);
    EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == stored && late->ld_rsp.status == LD_OK &&
                    late->ld_rsp.data == stored,
           "reset %d cycles after the load: the word loaded %s 0x%llx and %s 0x%llx, the store wrote 0x%llx", delay,
           status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data,
           status_name(late->ld_rsp.status), (unsigned long long)late->ld_rsp.data, (unsigned long long)stored);
    EXPECT(env, ce == 0 && ue == 0, "reset %d cycles after the load: DATA_CE %u and DATA_UE %u after reset", delay,
           ce, ue);
  }
}
