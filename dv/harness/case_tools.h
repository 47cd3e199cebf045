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

}  // namespace cases
}  // namespace stv
