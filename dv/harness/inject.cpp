// =============================================================================
// inject.cpp : error injection through the APB registers, with its outcome list
// =============================================================================
#include "inject.h"

#include "regs.h"

namespace stv {

uint32_t Injector::read(uint32_t addr) {
  uint32_t v = 0;
  env_.apb_read(addr, &v);
  return v;
}

bool Injector::probe() {
  bool err = true;
  uint32_t id = 0;
  env_.apb_read(reg::kId, &id, &err);
  if (err || id != reg::kIdReset) {
    STV_FAIL(env_.cycle(), "inject: the ID register reads 0x%08x (PSLVERR %d), so the injection registers "
                           "cannot be trusted (missing feature: stv_ras registers)", id, err);
    return false;
  }
  env_.apb_write(reg::kInjPos, reg::inj_pos(5, 9), &err);
  uint32_t pos = read(reg::kInjPos);
  if (err || pos != reg::inj_pos(5, 9)) {
    STV_FAIL(env_.cycle(), "inject: INJ_POS does not hold a write (missing feature: injection registers)");
    return false;
  }
  return true;
}

namespace {

// Data-bit pairs whose code columns XOR to 0xFF, the poison syndrome
bool poison_alias(int pos0, int pos1) {
  static const int kPairs[8][2] = {{0, 59}, {3, 60}, {9, 61}, {19, 62}, {34, 63}, {35, 58}, {50, 57}, {55, 56}};
  for (const auto& pair : kPairs)
    if ((pos0 == pair[0] && pos1 == pair[1]) || (pos0 == pair[1] && pos1 == pair[0])) return true;
  return false;
}

}  // namespace

bool Injector::data_error(uint64_t addr, uint64_t value, int bits) {
  Injection inj;
  inj.cycle = env_.cycle();
  inj.addr = addr;
  inj.bits = bits;
  Rng& rng = env_.rng;
  inj.pos0 = int(rng.below(72));
  inj.pos1 = bits == 2 ? int((inj.pos0 + 1 + rng.below(71)) % 72) : inj.pos0;

  if (bits == 2) env_.ref.provoked.ecc = true;

  // An empty transaction per thread: its TXEND waits until every earlier store
  // of the thread is in its bank, so the armed flip lands in our store.
  for (int t = 0; t < 2; ++t) {
    if (env_.ref.thread(t).depth > 0) continue;
    env_.do_tx(t, OP_TXBEGIN);
    env_.do_tx(t, OP_TXEND);
  }
  uint32_t ce0 = read(reg::cnt_err(reg::kDataCe));
  uint32_t ue0 = read(reg::cnt_err(reg::kDataUe));
  env_.apb_write(reg::kIrqStatus, reg::kIrqInjDone);
  env_.apb_write(reg::kInjPos, reg::inj_pos(inj.pos0, inj.pos1));
  env_.apb_write(reg::kInjCtrl, reg::kInjArm | reg::inj_target(reg::kInjData) | reg::inj_flip(bits == 2 ? 3 : 1));
  env_.do_store(0, addr, value);

  bool done = false;
  for (int i = 0; i < 50 && !done && !Log::get().stopped(); ++i) {
    done = (read(reg::kIrqStatus) & reg::kIrqInjDone) != 0;
    if (!done) env_.run(4);
  }
  if (!done) {
    inj.outcome = "the armed injection never flipped its bits";
    list_.push_back(inj);
    return false;
  }

  OpP ld = env_.do_load(1, addr);
  uint32_t ce1 = read(reg::cnt_err(reg::kDataCe));
  uint32_t ue1 = read(reg::cnt_err(reg::kDataUe));
  char buf[160];
  if (bits == 1) {
    inj.ok = ld->ld_rsp.status == LD_OK && ce1 == ce0 + 1 && ld->replays == 0 &&
             ld->done_cycle == ld->accept_cycle + 4;
    snprintf(buf, sizeof buf, "load %s after %d replays, DATA_CE +%u, %llu cycles", status_name(ld->ld_rsp.status),
             ld->replays, ce1 - ce0, (unsigned long long)(ld->done_cycle - ld->accept_cycle));
  } else if (poison_alias(inj.pos0, inj.pos1)) {
    // Two flipped columns that XOR to the poison syndrome read as a poisoned
    // word, which counts no error
    inj.ok = ld->ld_rsp.status == LD_POISON && ue1 == ue0;
    snprintf(buf, sizeof buf, "load %s, DATA_UE +%u (poison alias)", status_name(ld->ld_rsp.status), ue1 - ue0);
  } else {
    // A dirty line: the word is poisoned in place
    inj.ok = ld->ld_rsp.status == LD_POISON && ue1 == ue0 + 1;
    snprintf(buf, sizeof buf, "load %s, DATA_UE +%u", status_name(ld->ld_rsp.status), ue1 - ue0);
  }
  inj.outcome = buf;
  list_.push_back(inj);
  return inj.ok;
}

int Injector::single_missed() const {
  int n = 0;
  for (const auto& i : list_) n += i.bits == 1 && !i.ok;
  return n;
}

void Injector::print() const {
  int ok = 0;
  for (const auto& i : list_) ok += i.ok;
  printf("injected %zu errors, %d handled as specified\n", list_.size(), ok);
  for (const auto& i : list_) {
    if (i.ok) continue;
    printf("  MISSED cycle %llu addr 0x%llx %d-bit pos %d/%d: %s\n", (unsigned long long)i.cycle,
           (unsigned long long)i.addr, i.bits, i.pos0, i.pos1, i.outcome.c_str());
  }
}

}  // namespace stv
