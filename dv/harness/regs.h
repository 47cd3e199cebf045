// =============================================================================
// regs.h : register offsets and fields of the APB window
// =============================================================================
#pragma once

#include <cstdint>

namespace stv {
namespace reg {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kConfig = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kScrubInterval = 0x00C;
constexpr uint32_t kFabTimeout = 0x010;
constexpr uint32_t kErrStatus = 0x020;
constexpr uint32_t kErrAddrLo = 0x024;
constexpr uint32_t kErrAddrHi = 0x028;
constexpr uint32_t kErrOverflow = 0x02C;
constexpr uint32_t kIrqStatus = 0x030;
constexpr uint32_t kIrqEnable = 0x034;
constexpr uint32_t kInjCtrl = 0x040;
constexpr uint32_t kInjPos = 0x044;
constexpr uint32_t kCntCommit0 = 0x280;
constexpr uint32_t kCntCommit1 = 0x284;
constexpr uint32_t kCntSigHit0 = 0x288;
constexpr uint32_t kCntSigHit1 = 0x28C;
constexpr uint32_t kCntRetrySent = 0x290;
constexpr uint32_t kCntTokenAcq = 0x294;

inline uint32_t cnt_err(int cls) { return 0x100 + 4 * uint32_t(cls); }
inline uint32_t cnt_abort(int thread, int cause) { return (thread ? 0x240 : 0x200) + 4 * uint32_t(cause); }

// Reset values
constexpr uint32_t kIdReset = 0x53540100;
constexpr uint32_t kConfigReset = 0x10201037;
constexpr uint32_t kCtrlReset = 0x00000001;
constexpr uint32_t kScrubReset = 0x00000400;
constexpr uint32_t kFabTimeoutReset = 0x00001000;
constexpr uint32_t kInjCtrlReset = 0x0000F000;

// Error classes
constexpr int kDataCe = 1;
constexpr int kDataUe = 2;
constexpr int kDataPoison = 3;
constexpr int kTagParity = 4;
constexpr int kTagFatal = 5;
constexpr int kStateParity = 6;
constexpr int kSigParity = 7;
constexpr int kFabTimeoutClass = 8;
constexpr int kFabFatal = 9;

// INJ_CTRL fields
constexpr uint32_t kInjArm = 1u << 0;
inline uint32_t inj_target(int t) { return uint32_t(t & 7) << 4; }
inline uint32_t inj_flip(int f) { return uint32_t(f & 3) << 8; }
inline uint32_t inj_copies(int c) { return uint32_t(c & 15) << 12; }
inline uint32_t inj_pos(int p0, int p1) { return uint32_t(p0 & 127) | (uint32_t(p1 & 127) << 16); }
constexpr int kInjData = 1;
constexpr int kInjTag = 2;
constexpr int kInjState = 3;
constexpr int kInjSig = 4;
constexpr int kInjVb = 5;

// IRQ bits
constexpr uint32_t kIrqCe = 1u << 0;
constexpr uint32_t kIrqUe = 1u << 1;
constexpr uint32_t kIrqParity = 1u << 2;
constexpr uint32_t kIrqFatal = 1u << 3;
constexpr uint32_t kIrqTimeout = 1u << 4;
constexpr uint32_t kIrqPoisonIn = 1u << 5;
constexpr uint32_t kIrqLogOverflow = 1u << 6;
constexpr uint32_t kIrqInjDone = 1u << 7;

}  // namespace reg
}  // namespace stv
