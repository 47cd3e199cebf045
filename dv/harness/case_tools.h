// =============================================================================
// case_tools.h : register and injection steps shared by directed tests
// =============================================================================
#pragma once

#include <cstdint>

#include "env.h"
#include "regs.h"

namespace stv {
namespace cases {

inline void bring_up(Env& env) {
  env.reset(8);
  env.run(40);
}

inline uint32_t read(Env& env, uint32_t addr) {
  uint32_t v = 0;
  env.apb_read(addr, &v);
  return v;
}

// Arms one injection and checks that INJ_CTRL holds it
inline bool arm(Env& env, int target, int flip, int pos0, int pos1, int copies = 0) {
  env.apb_write(reg::kIrqStatus, reg::kIrqInjDone);
  env.apb_write(reg::kInjPos, reg::inj_pos(pos0, pos1));
  env.apb_write(reg::kInjCtrl,
                reg::kInjArm | reg::inj_target(target) | reg::inj_flip(flip) | reg::inj_copies(copies));
  uint32_t ctrl = read(env, reg::kInjCtrl);
  EXPECT(env, ctrl & reg::kInjArm, "INJ_CTRL reads 0x%08x after arming", ctrl);
  return (ctrl & reg::kInjArm) != 0;
}

inline bool injected(Env& env) {
  for (int i = 0; i < 50; ++i) {
    if (read(env, reg::kIrqStatus) & reg::kIrqInjDone) return true;
    env.run(4);
  }
  STV_FAIL(env.cycle(), "the armed injection never flipped its bits (IRQ_STATUS.INJ_DONE stayed low)");
  return false;
}

inline uint64_t err_addr(Env& env) {
  return uint64_t(read(env, reg::kErrAddrLo)) | (uint64_t(read(env, reg::kErrAddrHi) & 0xfff) << 32);
}

// The first error log holds the state-word error with the set and address of
// its line
inline void expect_state_parity_log(Env& env, uint64_t line) {
  uint32_t status = read(env, reg::kErrStatus);
  uint64_t addr = err_addr(env);
  uint32_t set = uint32_t(line / kLineBytes) % uint32_t(kSets);
  EXPECT(env, (status & 1) && ((status >> 4) & 15) == uint32_t(reg::kStateParity) && ((status >> 8) & 7) == 3 &&
                  (status & 4) && ((status >> 24) & 0x7f) == set && addr == line,
         "ERR_STATUS 0x%08x ERR_ADDR 0x%llx, STATE_PARITY in unit TXS at set %u and 0x%llx expected", status,
         (unsigned long long)addr, set, (unsigned long long)line);
}

}  // namespace cases
}  // namespace stv
