// =============================================================================
// tag_upset_stolen_lookup.cpp : single-copy tag upsets under random traffic
// =============================================================================
#include <cstdio>
#include <vector>

#include "case_tools.h"
#include "inject.h"
#include "traffic.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kRunCycles   = 20000;
constexpr uint64_t kDrainCycles = 100000;
constexpr int      kGapMin      = 60;
constexpr int      kGapMax      = 160;
constexpr int      kTagBits     = 32;
constexpr int      kCopies      = 4;
constexpr double   kSnoopChance = 0.2;
const int          kSnoopedSet  = set_of_line(kCrowdRegion >> kOffsetBits);

// Plain lines 0 and 1 fall into the two crowd sets, so with 22 crowd lines
// every access goes to 12 lines of each set
TrafficConfig two_set_traffic() {
  TrafficConfig tc;
  tc.tx_lines = 0;
  tc.hot_lines = 0;
  tc.crowd_lines = 22;
  tc.plain_lines = 2;
  tc.crowd_p = 1.0;
  return tc;
}

}  // namespace

// =============================================================================
// Tag upsets in one copy under traffic
// =============================================================================
// Both threads run random plain and transactional loads and stores over 12
// lines in each of two sets, so installs keep evicting clean, dirty and
// written lines, and SNP_INV snoops reach the lines of the first set in one
// cycle of five. Every 60 to 160 cycles a TAG injection is armed for one
// random copy at a random tag or parity bit. No entry ever fails in more
// than one copy, so every upset must be replayed and repaired with no line
// lost: an ECC abort, a TAG_FATAL, or a load or memory word off the serial
// image fails the test. An injection that is still armed at the next turn is
// left in place, so INJ_POS is never written while armed.
STV_TEST(tag_upset_stolen_lookup) {
  const char* name = "tag_upset_stolen_lookup";
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.ref.provoked.tag = true;
  const uint64_t cycles = env.opt.cycles_given ? env.opt.cycles : kRunCycles;
  Traffic traffic(env, two_set_traffic(), env.opt.seed * 1000003 + 29);
  Rng rng(env.opt.seed * 15485863 + 29);
  std::vector<uint64_t> snooped;
  for (uint64_t line : traffic.lines())
    if (set_of_line(line) == kSnoopedSet) snooped.push_back(line);
  bool snooping = true;
  env.per_cycle = [&](uint64_t c) {
    traffic.step(c);
    if (snooping && rng.chance(kSnoopChance))
      env.home.send_snoop_to_l1(SNP_INV, snooped[rng.below(snooped.size())], c);
  };
  const uint32_t parity0 = read(env, reg::cnt_err(reg::kTagParity));
  const uint32_t fatal0 = read(env, reg::cnt_err(reg::kTagFatal));
  env.apb_write(reg::kIrqStatus, reg::kIrqInjDone);

  // Injections
  int armed = 0;
  int landed = 0;
  int still_armed = 0;
  int per_copy[kCopies] = {0, 0, 0, 0};
  const uint64_t end = env.cycle() + cycles;
  uint64_t next = env.cycle() + uint64_t(rng.range(kGapMin, kGapMax));
  while (env.cycle() < end && !Log::get().stopped()) {
    env.tick();
    if (env.cycle() < next) continue;
    next = env.cycle() + uint64_t(rng.range(kGapMin, kGapMax));
    if (read(env, reg::kInjCtrl) & reg::kInjArm) {
      ++still_armed;
      continue;
    }
    if (read(env, reg::kIrqStatus) & reg::kIrqInjDone) {
      ++landed;
      env.apb_write(reg::kIrqStatus, reg::kIrqInjDone);
    }
    const int copy = int(rng.below(kCopies));
    const int position = int(rng.below(kTagBits));
    env.apb_write(reg::kInjPos, reg::inj_pos(position, position));
    env.apb_write(reg::kInjCtrl, reg::kInjArm | reg::inj_target(reg::kInjTag) | reg::inj_flip(1) |
                                     reg::inj_copies(1 << copy));
    ++armed;
    ++per_copy[copy];
  }

  // Drain
  traffic.stop();
  snooping = false;
  env.apb_write(reg::kInjCtrl, 0);
  if (read(env, reg::kIrqStatus) & reg::kIrqInjDone) ++landed;
  env.run_until([&] { return traffic.drained(); }, kDrainCycles, "the programs to drain");
  env.run_until([&] { return env.home.idle(); }, kDrainCycles, "the fabric to go idle");

  // Memory against the serial image
  int words = 0;
  if (!Log::get().stopped()) {
    for (uint64_t line : traffic.lines()) env.home.send_snoop_to_l1(SNP_INV, line, env.cycle());
    env.wait_idle(kDrainCycles);
    for (uint64_t line : traffic.lines()) {
      const LineData& held = env.home.memory(line);
      for (int w = 0; w < kLineWords; ++w) {
        const uint64_t waddr = (line << kOffsetBits) + 8 * uint64_t(w);
        const uint64_t want = env.serial.committed(waddr);
        ++words;
        EXPECT(env, held.word[w] == want && !((held.poison >> w) & 1),
               "%s: memory word 0x%llx holds 0x%016llx (poison mask 0x%02x), 0x%016llx expected", name,
               (unsigned long long)waddr, (unsigned long long)held.word[w], held.poison,
               (unsigned long long)want);
      }
    }
  }
  env.per_cycle = nullptr;

  const uint32_t parity = read(env, reg::cnt_err(reg::kTagParity)) - parity0;
  const uint32_t fatal = read(env, reg::cnt_err(reg::kTagFatal)) - fatal0;
  const RefStats& rs = env.ref.stats();
  printf("%s: %llu units (%llu transactions), commits %llu/%llu, aborts %llu/%llu, loads checked %llu, %d memory "
         "words compared\n",
         name, (unsigned long long)traffic.units, (unsigned long long)traffic.txs, (unsigned long long)rs.commits[0],
         (unsigned long long)rs.commits[1], (unsigned long long)rs.aborts[0], (unsigned long long)rs.aborts[1],
         (unsigned long long)rs.loads_checked, words);
  printf("%s: %d injections armed (copies %d/%d/%d/%d), %d flipped, %d turns skipped while armed, TAG_PARITY %u, "
         "TAG_FATAL %u, WB_FULL %llu\n",
         name, armed, per_copy[0], per_copy[1], per_copy[2], per_copy[3], landed, still_armed, parity, fatal,
         (unsigned long long)env.home.stats().l1_reqs[REQ_WB_FULL]);
  EXPECT(env, fatal == 0, "%s: CNT_ERR_TAG_FATAL rose by %u, and no tag entry failed in more than one copy", name,
         fatal);
  EXPECT(env, landed > 0 && parity > 0, "%s: %d injections flipped and %u tag parity errors found, so the run "
                                        "missed its aim", name, landed, parity);
}
