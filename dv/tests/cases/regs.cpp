// =============================================================================
// regs.cpp : APB register access rules and reset values
// =============================================================================
#include "env.h"
#include "regs.h"

using namespace stv;

namespace {

void bring_up(Env& env) {
  env.reset(8);
  env.run(40);
}

uint32_t read(Env& env, uint32_t addr, bool* err = nullptr) {
  uint32_t v = 0;
  bool e = false;
  env.apb_read(addr, &v, &e);
  if (err) *err = e;
  return v;
}

}  // namespace

STV_TEST(regs_reset_values) {
  bring_up(env);
  struct Reset {
    uint32_t addr;
    uint32_t value;
    const char* name;
  };
  static const Reset values[] = {
      {reg::kId, reg::kIdReset, "ID"},
      {reg::kConfig, reg::kConfigReset, "CONFIG"},
      {reg::kCtrl, reg::kCtrlReset, "CTRL"},
      {reg::kScrubInterval, reg::kScrubReset, "SCRUB_INTERVAL"},
      {reg::kFabTimeout, reg::kFabTimeoutReset, "FAB_TIMEOUT"},
      {reg::kErrStatus, 0, "ERR_STATUS"},
      {reg::kErrAddrLo, 0, "ERR_ADDR_LO"},
      {reg::kErrAddrHi, 0, "ERR_ADDR_HI"},
      {reg::kErrOverflow, 0, "ERR_OVERFLOW"},
      {reg::kIrqStatus, 0, "IRQ_STATUS"},
      {reg::kIrqEnable, 0, "IRQ_ENABLE"},
      {reg::kInjCtrl, reg::kInjCtrlReset, "INJ_CTRL"},
      {reg::kInjPos, 0, "INJ_POS"},
      {reg::kCntCommit0, 0, "CNT_COMMIT0"},
      {reg::kCntRetrySent, 0, "CNT_RETRY_SENT"},
      {reg::kCntTokenAcq, 0, "CNT_TOKEN_ACQ"},
  };
  for (const auto& r : values) {
    bool err = true;
    uint32_t v = read(env, r.addr, &err);
    EXPECT(env, !err, "%s (0x%03x) raised PSLVERR", r.name, r.addr);
    EXPECT(env, v == r.value, "%s reads 0x%08x after reset, 0x%08x expected", r.name, v, r.value);
  }
  for (int cls = 1; cls <= 11; ++cls) {
    bool err = true;
    uint32_t v = read(env, reg::cnt_err(cls), &err);
    EXPECT(env, !err && v == 0, "CNT_ERR class %d reads 0x%08x (PSLVERR %d)", cls, v, err);
  }
  for (int t = 0; t < 2; ++t)
    for (int cause = 1; cause <= 9; ++cause) {
      bool err = true;
      uint32_t v = read(env, reg::cnt_abort(t, cause), &err);
      EXPECT(env, !err && v == 0, "CNT_ABORT%d cause %d reads 0x%08x (PSLVERR %d)", t, cause, v, err);
    }
}

STV_TEST(regs_access_rules) {
  bring_up(env);
  bool err = false;
  // Unmapped offsets and misaligned addresses
  static const uint32_t unmapped[] = {0x014, 0x018, 0x038, 0x048, 0x100, 0x200, 0x240, 0x130, 0x298, 0xFFC};
  for (uint32_t a : unmapped) {
    uint32_t v = read(env, a, &err);
    EXPECT(env, err && v == 0, "read of unmapped 0x%03x: PSLVERR %d data 0x%08x", a, err, v);
    env.apb_write(a, 0xffffffffu, &err);
    EXPECT(env, err, "write of unmapped 0x%03x did not raise PSLVERR", a);
  }
  uint32_t v = read(env, reg::kId + 2, &err);
  EXPECT(env, err && v == 0, "misaligned read: PSLVERR %d data 0x%08x", err, v);
  // Read-only registers ignore writes without an error
  env.apb_write(reg::kId, 0, &err);
  EXPECT(env, !err, "write to ID raised PSLVERR");
  EXPECT(env, read(env, reg::kId) == reg::kIdReset, "a write changed ID");
  // Read-write registers
  env.apb_write(reg::kScrubInterval, 0x1234, &err);
  EXPECT(env, !err && read(env, reg::kScrubInterval) == 0x1234, "SCRUB_INTERVAL did not hold a write");
  env.apb_write(reg::kFabTimeout, 0xffffffffu, &err);
  EXPECT(env, read(env, reg::kFabTimeout) == 0xffff, "FAB_TIMEOUT reserved bits do not read zero");
  env.apb_write(reg::kIrqEnable, 0xff, &err);
  EXPECT(env, read(env, reg::kIrqEnable) == 0xff, "IRQ_ENABLE did not hold 0xff");
  env.apb_write(reg::kInjPos, 0xffffffffu, &err);
  EXPECT(env, read(env, reg::kInjPos) == 0x007f007fu, "INJ_POS reads 0x%08x", read(env, reg::kInjPos));
  // A write to CTRL.CNT_CLEAR reads back as zero
  env.apb_write(reg::kCtrl, 0x3, &err);
  EXPECT(env, read(env, reg::kCtrl) == 0x1, "CTRL reads 0x%08x after writing 0x3", read(env, reg::kCtrl));
}

STV_TEST(regs_commit_counters) {
  bring_up(env);
  for (int i = 0; i < 3; ++i) {
    env.do_tx(0, OP_TXBEGIN);
    env.do_load(0, 0x80000000ull + 0x40 * uint64_t(i));
    env.do_tx(0, OP_TXEND);
  }
  env.do_tx(1, OP_TXBEGIN);
  env.do_tx(1, OP_TXABORT, false, 7);
  env.do_tx(1, OP_TXBEGIN);
  env.do_tx(1, OP_TXABORT, false, 8);
  uint32_t c0 = read(env, reg::kCntCommit0);
  uint32_t c1 = read(env, reg::kCntCommit1);
  uint32_t a1 = read(env, reg::cnt_abort(1, CAUSE_EXPLICIT));
  EXPECT(env, c0 == 3 && c1 == 0, "commit counters read %u and %u, 3 and 0 expected", c0, c1);
  EXPECT(env, a1 == 2, "CNT_ABORT1_EXPLICIT reads %u, 2 expected", a1);
  env.apb_write(reg::kCtrl, 0x3);
  EXPECT(env, read(env, reg::kCntCommit0) == 0, "CNT_CLEAR did not clear the commit counter");
}

// PREADY is high in every cycle out of reset, with or without an access
STV_TEST(regs_pready_idle) {
  env.reset(8);
  env.run(2);
  for (int i = 0; i < 64 && !Log::get().stopped(); ++i) {
    env.tick();
    EXPECT(env, env.out_.pready, "PREADY low in idle cycle %d after reset", i);
  }
}
