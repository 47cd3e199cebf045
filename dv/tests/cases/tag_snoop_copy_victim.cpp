// =============================================================================
// tag_snoop_copy_victim.cpp : dirty victim with a failing snoop tag copy
// =============================================================================
#include <cstdio>

#include "copy_steps.h"
#include "inject.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase        = 0x81c00400ull;
constexpr int      kStoredWord  = 5;
constexpr int      kSnoopCopy   = 1 << 3;
constexpr int      kTagParity   = 31;
constexpr int      kTagBit      = 4;
constexpr int      kExtraLoads  = kWays;

uint32_t err_class(uint32_t status) { return (status >> 4) & 15; }
uint32_t err_unit(uint32_t status) { return (status >> 8) & 7; }

}  // namespace

// =============================================================================
// Eviction through the snoop copy
// =============================================================================
// Seven lines fill a set. The install of new line X takes a flip into the
// snoop tag copy alone, and a plain store makes X dirty. Loads of the seven
// other lines leave X the oldest way, so the next new line of the set evicts
// it, and its victim read meets the failing copy. Only one copy fails, so the
// entry is repaired and X must leave as a WB_FULL with its data. TAG_PARITY
// is logged once and TAG_FATAL never. Should the choice after the repair
// take another way, more new lines are loaded until X leaves. Round 0 flips
// the parity bit and round 1 a tag bit, each in its own set.
STV_TEST(tag_snoop_copy_victim) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog writebacks(env, watch);
  Injector inj(env);
  if (!inj.probe()) return;

  const int positions[] = {kTagParity, kTagBit};
  for (int round = 0; round < 2 && !Log::get().stopped(); ++round) {
    const uint64_t set_base = kBase + kLineBytes * uint64_t(round);
    auto way_line = [&](int index) { return set_base + kWayStride * uint64_t(index); };
    const uint64_t x = way_line(kWays - 1);
    const uint64_t word = x + 8 * kStoredWord;
    const uint64_t value = 0x5e00000000000000ull | (uint64_t(round) << 8) | 0x5a;

    // Seven valid lines
    for (int i = 0; i < kWays - 1; ++i) env.do_load(0, way_line(i));
    env.wait_idle();
    env.apb_write(reg::kErrStatus, 1);
    const uint32_t parity0 = read(env, reg::cnt_err(reg::kTagParity));
    const uint32_t fatal0 = read(env, reg::cnt_err(reg::kTagFatal));

    // X installed with the upset in the snoop copy, then made dirty
    if (!arm(env, reg::kInjTag, 1, positions[round], positions[round], kSnoopCopy)) return;
    const uint64_t from = env.cycle();
    OpP fill = env.do_load(0, x);
    if (!injected(env)) return;
    env.do_store(0, word, value);
    env.do_tx(0, OP_TXSTAT);
    EXPECT(env, fill->ld_rsp.status == LD_OK, "round %d: the fill load of X returned %s", round,
           status_name(fill->ld_rsp.status));

    // X the oldest way, then a new line of the set
    for (int i = 0; i < kWays - 1; ++i) env.do_load(0, way_line(i));
    env.do_load(0, way_line(kWays));
    env.wait_idle();
    int extra = 0;
    while (writebacks.of(line_of(x), from).empty() && extra < kExtraLoads && !Log::get().stopped()) {
      env.do_load(0, way_line(kWays + 1 + extra));
      env.wait_idle();
      ++extra;
    }
    const uint32_t parity1 = read(env, reg::cnt_err(reg::kTagParity));
    const uint32_t fatal1 = read(env, reg::cnt_err(reg::kTagFatal));
    const uint32_t status = read(env, reg::kErrStatus);
    const uint32_t overflow = read(env, reg::kErrOverflow);
    const uint64_t logged = err_addr(env);
    printf("tag_snoop_copy_victim: round %d (flip at %d): %zu writebacks of X, %d more loads, TAG_PARITY +%u, "
           "TAG_FATAL +%u, ERR_STATUS 0x%08x at 0x%llx\n",
           round, positions[round], writebacks.of(line_of(x), from).size(), extra, parity1 - parity0,
           fatal1 - fatal0, status, (unsigned long long)logged);

    // X left once, as a WB_FULL with the serial image
    const auto left = writebacks.of(line_of(x), from);
    EXPECT(env, left.size() == 1, "round %d: X (0x%llx) left with %zu writebacks, one WB_FULL expected", round,
           (unsigned long long)x, left.size());
    if (!left.empty()) {
      const WritebackLog::Entry& e = *left.front();
      EXPECT(env, e.op == REQ_WB_FULL && e.data.poison == 0,
             "round %d: X left as %s with poison mask 0x%02x, an unpoisoned WB_FULL expected", round, req_name(e.op),
             e.data.poison);
      for (int w = 0; w < kLineWords; ++w) {
        const uint64_t want = env.serial.committed(x + 8 * uint64_t(w));
        EXPECT(env, e.data.word[w] == want, "round %d: word %d of X left as 0x%016llx, 0x%016llx expected", round, w,
               (unsigned long long)e.data.word[w], (unsigned long long)want);
      }
    }

    // One repair, logged as TAG_PARITY of X
    EXPECT(env, fatal1 == fatal0, "round %d: CNT_ERR_TAG_FATAL rose by %u with one failing tag copy", round,
           fatal1 - fatal0);
    EXPECT(env, parity1 == parity0 + 1, "round %d: CNT_ERR_TAG_PARITY rose by %u, 1 expected", round,
           parity1 - parity0);
    EXPECT(env, (status & 1) && !(status & 2) && (status & 4) && err_class(status) == uint32_t(reg::kTagParity) &&
                    err_unit(status) == 1 && logged == x && overflow == 0,
           "round %d: ERR_STATUS 0x%08x ERR_ADDR 0x%llx ERR_OVERFLOW %u, one TAG_PARITY in unit TAG at 0x%llx "
           "expected",
           round, status, (unsigned long long)logged, overflow, (unsigned long long)x);

    // X read back, then snooped out to memory
    if (Log::get().stopped()) return;
    OpP again = env.do_load(1, word);
    EXPECT(env, again->ld_rsp.status == LD_OK && again->ld_rsp.data == value,
           "round %d: load of X after its eviction returned %s 0x%016llx, 0x%016llx stored", round,
           status_name(again->ld_rsp.status), (unsigned long long)again->ld_rsp.data, (unsigned long long)value);
    env.home.send_snoop_to_l1(SNP_INV, line_of(x), env.cycle());
    env.wait_idle();
    const LineData& held = env.home.memory(line_of(x));
    for (int w = 0; w < kLineWords; ++w) {
      const uint64_t want = env.serial.committed(x + 8 * uint64_t(w));
      EXPECT(env, held.word[w] == want && !((held.poison >> w) & 1),
             "round %d: memory word %d of X holds 0x%016llx (poison mask 0x%02x), 0x%016llx expected", round, w,
             (unsigned long long)held.word[w], held.poison, (unsigned long long)want);
    }
  }
}
