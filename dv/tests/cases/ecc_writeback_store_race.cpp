// =============================================================================
// ecc_writeback_store_race.cpp : load correction write-back against a store
// =============================================================================
#include <cstdio>
#include <string>

#include "case_tools.h"
#include "env.h"
#include "inject.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80d40000ull;
constexpr int kFirst = -14;
constexpr int kLast = 6;
constexpr uint64_t kLead = 8;
constexpr uint64_t kCorrectedLatency = 4;

void fence(Env& env) {
  env.do_tx(0, OP_TXBEGIN);
  env.do_tx(0, OP_TXEND);
  env.wait_idle();
}

}  // namespace

// =============================================================================
// Corrected-word write-back against a full store to the same word
// =============================================================================
// The word holds a single-bit error. Thread 0 loads it on port 0, so its
// correction is written back, and thread 1 stores a new value to the whole
// word at an offset from the load. The offsets run from well before the
// load to after its write-back, which puts the store's bank write into
// every cycle between the load's read and its write-back. A write-back that
// lands after the store's write puts the old word back, so a load of the
// word after both must return the stored value at every offset.
STV_TEST(ecc_writeback_store_race) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.apb_write(reg::kCtrl, 0);

  const uint64_t word = kBase + 5 * 8;
  env.do_store(0, word, 1);
  fence(env);

  int corrected = 0;
  int wrong = 0;
  std::string trace;
  for (int offset = kFirst; offset <= kLast && !Log::get().stopped(); ++offset) {
    const uint64_t old_value = 0x3c00000000000000ull | (uint64_t(offset + 64) << 8);
    const uint64_t new_value = 0xc300000000000000ull | (uint64_t(offset + 64) << 8);
    if (!arm(env, reg::kInjData, 1, 9, 9)) return;
    env.do_store(0, word, old_value);
    if (!injected(env)) return;
    fence(env);

    const uint64_t start = env.cycle() + kLead;
    OpP load = env.core.load(0, word, SIZE_8, 0);
    load->not_before = start;
    OpP store = env.core.store(1, word, new_value);
    store->not_before = uint64_t(int64_t(start) + offset);
    env.run_until([&] { return load->done && store->accepted; }, 2000, "the load and the store");
    fence(env);

    const bool took_fix = load->done_cycle - load->accept_cycle == kCorrectedLatency;
    corrected += took_fix;
    OpP check = env.do_load(0, word);
    const bool ok = check->ld_rsp.status == LD_OK && check->ld_rsp.data == new_value;
    wrong += !ok;
    trace += " " + std::to_string(int64_t(store->accept_cycle) - int64_t(load->accept_cycle)) +
             (took_fix ? "c" : "") + (ok ? "" : "!");
    EXPECT(env, ok, "store accepted %lld cycles from the corrected load: word reads 0x%llx, 0x%llx expected",
           (long long)(int64_t(store->accept_cycle) - int64_t(load->accept_cycle)),
           (unsigned long long)check->ld_rsp.data, (unsigned long long)new_value);
  }
  env.apb_write(reg::kCtrl, 1);

  printf("ecc_writeback_store_race: store accept minus load accept per trial (c corrected load, ! word lost)\n");
  printf(" %s\n", trace.c_str());
  printf("ecc_writeback_store_race: %d of %d loads corrected, %d words lost\n", corrected, kLast - kFirst + 1,
         wrong);
  EXPECT(env, corrected > 0, "no load found the single-bit error, so no write-back met the store");
}
