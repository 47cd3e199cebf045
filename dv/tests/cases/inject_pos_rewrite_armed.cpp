// =============================================================================
// inject_pos_rewrite_armed.cpp : injection positions rewritten while armed
// =============================================================================
#include <cstdio>

#include "case_tools.h"
#include "inject.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kLine        = 0x81d00800ull;
constexpr uint64_t kWord        = kLine + 8 * 6;
constexpr uint64_t kValue       = 0x0c0ffee012345678ull;
constexpr int      kVbPosition  = 9;
constexpr int      kNewPosition = 20;
constexpr uint32_t kNewSyndrome = 0x43;  // column of data bit 20

uint32_t err_class(uint32_t status) { return (status >> 4) & 15; }
uint32_t err_unit(uint32_t status) { return (status >> 8) & 7; }
uint32_t err_syndrome(uint32_t status) { return (status >> 16) & 0xff; }

}  // namespace

// =============================================================================
// VB arm left waiting, then a DATA arm
// =============================================================================
// A VB injection is armed and no line moves to the victim buffer. INJ_POS
// and INJ_CTRL are then written again for the DATA target at another
// position. The next bank write, a full store to a dirty line, must take the
// new position: one flipped data bit, so INJ_DONE rises and ARM clears, and
// the load of the word is corrected in T+4 with the stored value, DATA_CE
// counted and logged with the word address and the syndrome of that bit.
STV_TEST(inject_pos_rewrite_armed) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;

  // The line dirty and its stores in the banks
  env.do_store(0, kLine, 1);
  for (int t = 0; t < 2; ++t) {
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();
  env.apb_write(reg::kErrStatus, 1);
  const uint32_t ce0 = read(env, reg::cnt_err(reg::kDataCe));
  const uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));

  // Two arms, the first never taken
  if (!arm(env, reg::kInjVb, 1, kVbPosition, kVbPosition)) return;
  env.run(20);
  const uint32_t waiting = read(env, reg::kInjCtrl);
  EXPECT(env, waiting & reg::kInjArm, "INJ_CTRL reads 0x%08x with no victim buffer insertion", waiting);
  if (!arm(env, reg::kInjData, 1, kNewPosition, kNewPosition)) return;
  const uint32_t pos = read(env, reg::kInjPos);
  EXPECT(env, pos == reg::inj_pos(kNewPosition, kNewPosition), "INJ_POS reads 0x%08x after its rewrite, 0x%08x written",
         pos, reg::inj_pos(kNewPosition, kNewPosition));

  // The flipped store
  if (Log::get().stopped()) return;
  env.do_store(0, kWord, kValue);
  if (!injected(env)) return;
  const uint32_t ctrl = read(env, reg::kInjCtrl);
  EXPECT(env, !(ctrl & reg::kInjArm), "INJ_CTRL reads 0x%08x after INJ_DONE, ARM clear expected", ctrl);

  // Corrected on the load
  OpP load = env.do_load(1, kWord);
  const uint32_t ce1 = read(env, reg::cnt_err(reg::kDataCe));
  const uint32_t ue1 = read(env, reg::cnt_err(reg::kDataUe));
  const uint32_t status = read(env, reg::kErrStatus);
  const uint64_t logged = err_addr(env);
  printf("inject_pos_rewrite_armed: load %s 0x%016llx after %d replays in %llu cycles, DATA_CE +%u, DATA_UE +%u, "
         "ERR_STATUS 0x%08x at 0x%llx\n",
         status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data, load->replays,
         (unsigned long long)(load->done_cycle - load->accept_cycle), ce1 - ce0, ue1 - ue0, status,
         (unsigned long long)logged);
  EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == kValue && load->replays == 0 &&
                  load->done_cycle == load->accept_cycle + 4,
         "load of the flipped word returned %s 0x%016llx after %d replays in %llu cycles, LD_OK 0x%016llx in 4 "
         "expected",
         status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data, load->replays,
         (unsigned long long)(load->done_cycle - load->accept_cycle), (unsigned long long)kValue);
  EXPECT(env, ce1 == ce0 + 1 && ue1 == ue0, "DATA_CE rose by %u and DATA_UE by %u, 1 and 0 expected", ce1 - ce0,
         ue1 - ue0);
  EXPECT(env, (status & 1) && (status & 4) && err_class(status) == uint32_t(reg::kDataCe) && err_unit(status) == 2 &&
                  err_syndrome(status) == kNewSyndrome && logged == kWord,
         "ERR_STATUS 0x%08x ERR_ADDR 0x%llx, DATA_CE in unit DATA at 0x%llx with syndrome 0x%02x expected", status,
         (unsigned long long)logged, (unsigned long long)kWord, kNewSyndrome);
}
