// =============================================================================
// scrub_writeback_starve.cpp : scrub write-back behind loads on its bank
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "case_tools.h"
#include "inject.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80c80000ull;
constexpr uint32_t kInterval = 2;
constexpr uint64_t kSweepLimit = 40000;
constexpr int kBoundCycles = 9;
constexpr int kQuietFirst = -16;
constexpr int kQuietLast = 24;
constexpr int kLoadedFirst = 1;
constexpr int kLoadedExtra = 24;
constexpr int kLandedRun = 3;
constexpr int kNever = 1 << 20;
constexpr int kBroken = kNever + 1;
constexpr uint64_t kCleanLatency = 3;

// ERR_STATUS fields
constexpr uint32_t kValid = 1u << 0;
constexpr uint32_t kAddrValid = 1u << 2;
constexpr int kUnitData = 2;

void fence(Env& env) {
  env.do_tx(0, OP_TXBEGIN);
  env.do_tx(0, OP_TXEND);
  env.wait_idle();
}

// A full store of `value` whose bank write takes one flipped data bit
bool store_with_ce(Env& env, uint64_t addr, uint64_t value) {
  if (!arm(env, reg::kInjData, 1, 5, 5)) return false;
  env.do_store(0, addr, value);
  if (!injected(env)) return false;
  fence(env);
  return !Log::get().stopped();
}

int weight(uint32_t v) {
  int n = 0;
  for (; v; v &= v - 1) ++n;
  return n;
}

struct Probe {
  int offset = 0;        // accept cycle of the probe minus X's report
  int first = 0;         // first accept of the probe minus X's report
  bool clean = false;    // answered in 3 cycles, so the word needed no correction
  int replays = 0;
  uint32_t counted = 0;  // DATA_CE events of the visit and the probe
};

// Smallest offset from which every probe found the word repaired, kNever if
// none did, kBroken if a later probe found the error again
int landing(const std::vector<Probe>& probes) {
  int from = kNever;
  for (const Probe& p : probes)
    if (p.clean && p.offset < from) from = p.offset;
  for (const Probe& p : probes)
    if (!p.clean && p.offset >= from) return kBroken;
  return from;
}

std::string offsets(const std::vector<Probe>& probes) {
  std::string out;
  for (const Probe& p : probes) {
    out += " " + std::to_string(p.offset) + (p.clean ? "+" : "-");
    if (p.replays) out += "(" + std::to_string(p.first) + ")";
  }
  return out;
}

}  // namespace

// =============================================================================
// Scrub write-back under loads on its bank
// =============================================================================
// R and X are dirty with a single-bit error in word 3, and word 3 of H shares
// X's bank. The scrubber reports R and then X through DATA_CE a fixed number
// of cycles later, and both errors are put back after every visit. One load
// of X's word 3 on port 0 probes the word at an offset from X's report. A
// probe that finds the error is answered in 4 cycles and one that finds the
// corrected word in 3, so the offset from which every probe is answered in 3
// cycles is the landing of the write-back. A probe inside the scrubber's
// interlock is replayed and counts at its last acceptance.
//
// Quiet probes are placed from R's report, so they can come before X's. Loaded
// probes follow X's report while thread 0 reads H on both load ports in every
// cycle from R's report on. The write-back is granted within 9 cycles of its
// first refusal, so the loaded landing may exceed the quiet one by 9 cycles at
// most. At least one loaded probe at or past the quiet landing must find the
// error, which shows that the loads held the write-back. Every probe returns
// the stored value, DATA_CE counts X once and the probe again only when it
// found the error, and the log holds the scrubber's event for X with the word
// address.
STV_TEST(scrub_writeback_starve) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.apb_write(reg::kCtrl, 0);
  env.apb_write(reg::kScrubInterval, kInterval);
  env.apb_write(reg::kIrqEnable, reg::kIrqCe);

  const uint64_t r_word = kBase + 3 * 8;
  const uint64_t word = kBase + kLineBytes + 3 * 8;
  const uint64_t hot = kBase + 3 * kLineBytes + 3 * 8;
  env.do_store(0, r_word, 0x1000);
  env.do_store(0, word, 0x3000);
  env.do_load(1, hot);
  fence(env);

  // Reports of R and X, the probe and the loads on the bank
  bool loaded_mode = false;
  bool hammer = false;
  bool last_irq = false;
  uint64_t rise = 0;
  uint64_t at_r = 0;
  int64_t distance = 0;
  int offset = 0;
  OpP probe;
  env.core.stream = [&](int t, bool store) -> OpP {
    if (!hammer || store || t != 0) return nullptr;
    return env.core.load(0, hot);
  };
  env.per_cycle = [&](uint64_t cycle) {
    const bool irq = env.out_.irq;
    if (irq && !last_irq && !rise) {
      rise = cycle;
      if (!at_r) {
        at_r = cycle;
        hammer = loaded_mode;
        if (!loaded_mode && distance) {
          probe = env.core.load(1, word, SIZE_8, 0);
          probe->not_before = uint64_t(int64_t(cycle) + distance + offset);
        }
      } else if (loaded_mode && !probe) {
        probe = env.core.load(1, word, SIZE_8, 0);
        probe->not_before = cycle + uint64_t(offset);
      }
    }
    last_irq = irq;
  };

  // Both errors back after a visit
  uint64_t trial = 0;
  uint64_t value = 0;
  auto clear = [&] {
    env.apb_write(reg::kIrqStatus, reg::kIrqCe);
    env.apb_write(reg::kErrStatus, kValid);
    rise = 0;
  };
  auto rearm = [&]() -> bool {
    clear();
    value = 0x5c00000000000000ull | (trial++ << 8);
    if (!store_with_ce(env, r_word, value | 1) || !store_with_ce(env, word, value)) return false;
    clear();
    at_r = 0;
    return true;
  };

  // One visit: R's report, then X's
  uint64_t at_x = 0;
  auto visit = [&]() -> bool {
    env.run_until([&] { return rise != 0; }, kSweepLimit, "the scrubber to report R");
    if (!rise) return false;
    clear();
    env.run_until([&] { return rise != 0; }, 400, "the scrubber to report X");
    at_x = rise;
    return rise != 0;
  };

  // R to X distance, quiet
  if (!rearm()) return;
  env.apb_write(reg::kCtrl, 1);
  if (!visit()) return;
  distance = int64_t(at_x) - int64_t(at_r);
  if (!rearm()) return;

  bool log_checked = false;
  int off_distance = 0;
  auto run_probe = [&](bool loads, int at, Probe* out) -> bool {
    const uint32_t ce0 = read(env, reg::cnt_err(reg::kDataCe));
    loaded_mode = loads;
    offset = at;
    probe.reset();
    if (!visit()) return false;
    env.run_until([&] { return probe && probe->done; }, 400, "the probe of X");
    if (!probe || !probe->done) return false;
    hammer = false;
    env.run_until([&] { return env.core.idle(0) && env.core.idle(1); }, 2000, "the loads on the bank to finish");
    env.wait_idle();
    env.run(20);

    const uint32_t counted = read(env, reg::cnt_err(reg::kDataCe)) - ce0 - 1;
    const uint32_t status = read(env, reg::kErrStatus);
    const uint32_t overflow = read(env, reg::kErrOverflow);
    const uint64_t reference = loads ? at_x : at_r + uint64_t(distance);
    out->offset = int(int64_t(probe->accept_cycle) - int64_t(reference));
    out->first = int(int64_t(probe->first_accept) - int64_t(reference));
    out->clean = probe->done_cycle - probe->accept_cycle == kCleanLatency;
    out->replays = probe->replays;
    out->counted = counted;
    EXPECT(env, probe->ld_rsp.status == LD_OK && probe->ld_rsp.data == value,
           "probe %d cycles from X's report returned %s 0x%llx, 0x%llx expected", out->offset,
           status_name(probe->ld_rsp.status), (unsigned long long)probe->ld_rsp.data, (unsigned long long)value);

    // A quiet probe ahead of the scrubber may take the error first
    const bool counts = counted == (out->clean ? 1u : 2u) || (!loads && !out->clean && counted == 1);
    EXPECT(env, counts, "DATA_CE rose by %u for X over a visit and a probe %d cycles from the report answered in %llu",
           counted, out->offset, (unsigned long long)(probe->done_cycle - probe->accept_cycle));
    if (!loads && out->clean && int64_t(at_x) - int64_t(at_r) != distance) ++off_distance;
    if (loads) {
      EXPECT(env, overflow == counted - 1, "ERR_OVERFLOW reads %u after %u DATA_CE events for X", overflow, counted);
      if (!log_checked) {
        log_checked = true;
        const int cls = int((status >> 4) & 0xf);
        const int unit = int((status >> 8) & 0x7);
        const uint32_t syndrome = (status >> 16) & 0xff;
        const uint64_t addr = err_addr(env);
        EXPECT(env, (status & kValid) && (status & kAddrValid) && cls == reg::kDataCe && unit == kUnitData,
               "ERR_STATUS reads 0x%08x after X's report, DATA_CE from DATA with an address expected", status);
        EXPECT(env, addr == word, "ERR_ADDR reads 0x%llx, the word address 0x%llx expected",
               (unsigned long long)addr, (unsigned long long)word);
        EXPECT(env, weight(syndrome) % 2 == 1, "the logged syndrome 0x%02x is not that of a single-bit error",
               syndrome);
      }
    }
    return rearm();
  };

  // Probes from an early offset until a run of them finds the word repaired
  auto scan = [&](bool loads, int from, int last, std::vector<Probe>* probes) {
    int run = 0;
    for (int at = from; at <= last && run < kLandedRun; ++at) {
      Probe p;
      if (!run_probe(loads, at, &p)) return false;
      probes->push_back(p);
      run = p.clean ? run + 1 : 0;
    }
    return true;
  };

  std::vector<Probe> quiet;
  std::vector<Probe> loaded;
  const int quiet_first = std::max(kQuietFirst, int(4 - distance));
  bool ran = scan(false, quiet_first, kQuietLast, &quiet);
  const int quiet_at = landing(quiet);
  const bool quiet_ok = quiet_at < kNever && quiet_at > quiet_first;
  if (ran && quiet_ok) ran = scan(true, kLoadedFirst, quiet_at + kBoundCycles + kLoadedExtra, &loaded);
  const int loaded_at = landing(loaded);
  env.apb_write(reg::kCtrl, 0);
  env.per_cycle = nullptr;
  env.core.stream = nullptr;
  env.wait_idle();

  int held = 0;
  for (const Probe& p : loaded) held += !p.clean && quiet_ok && p.offset >= quiet_at;
  printf("scrub_writeback_starve: X reported %lld cycles after R, probe offsets from X's report (+ repaired, - "
         "error, first acceptance of a replayed probe in brackets)\n",
         (long long)distance);
  printf("  quiet %s\n", offsets(quiet).c_str());
  printf("  loaded%s\n", offsets(loaded).c_str());
  printf("scrub_writeback_starve: repaired from %d cycles quiet and %d with two loads per cycle on the bank, %d "
         "loaded probes at or past the quiet landing found the error\n",
         quiet_at, loaded_at, held);
  EXPECT(env, quiet_ok, "quiet probes from %d to %d cycles gave no landing (%d)", quiet_first, kQuietLast, quiet_at);
  EXPECT(env, off_distance == 0, "in %d quiet visits X was not reported %lld cycles after R", off_distance,
         (long long)distance);
  EXPECT(env, loaded_at < kNever,
         "with loads on the bank no offset up to %d cycles after the report gave a landing (%d)",
         quiet_at + kBoundCycles + kLoadedExtra, loaded_at);
  EXPECT(env, loaded_at <= quiet_at + kBoundCycles,
         "X was repaired %d cycles after its report with loads on its bank and %d without, %d more at most",
         loaded_at, quiet_at, kBoundCycles);
  EXPECT(env, held > 0, "no loaded probe at or past the quiet landing found the error, so the loads never held "
                        "the write-back");
}
