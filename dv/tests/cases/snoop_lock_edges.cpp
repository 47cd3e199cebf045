// =============================================================================
// snoop_lock_edges.cpp : snoops swept across an eviction in their set
// =============================================================================
#include <cstdio>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80c80000ull;
constexpr int kSetWays = 8;
constexpr int kLastOffset = 40;

uint64_t value_of(int round, int way) { return 0x5100000000000000ull | (uint64_t(round) << 8) | uint64_t(way); }

}  // namespace

// =============================================================================
// Snoop around the victim lock of an install
// =============================================================================
// Eight dirty lines fill one set, and a load miss to a ninth line of the set
// evicts one of them, found by a first round without a snoop. A snoop of that
// victim, or of another line of the set, is swept from 1 to 40 cycles after
// the fill's last data beat, so that it arrives in the cycle the install
// takes its victim lock, in the cycles around it and in the cycle the lock
// drops, and its set lock rises in the cycle the install asks for a victim.
// Every answer with data must carry the committed word, and memory must hold
// every line's committed data once the set is snooped out.
STV_TEST(snoop_install_set_edges) {
  bring_up(env);
  PortWatch watch(env);
  int round = 0;
  int with_data = 0;

  // The snoop leaves a fixed number of cycles after the fill's last beat
  bool armed = false;
  int armed_op = SNP_INV;
  int armed_offset = 0;
  uint64_t armed_fill = 0;
  uint64_t armed_snooped = 0;
  uint64_t armed_start = 0;
  watch.each_cycle = [&](uint64_t c) {
    if (armed && watch.granted(armed_fill, armed_start) != 0) {
      env.home.send_snoop_to_l1(armed_op, armed_snooped, c + uint64_t(armed_offset));
      armed = false;
    }
  };

  // One round fills a set with eight dirty lines, evicts one with a load
  // miss while the snoop of op arrives, if any, and snoops the set out. It
  // returns the way whose line was written back.
  auto run_round = [&](int target, int op, int offset, bool snoop) {
    const uint64_t set_base = kBase + kLineBytes * uint64_t(round % 64);
    for (int way = 0; way < kSetWays; ++way) {
      env.do_store(1, set_base + kWayStride * uint64_t(way), value_of(round, way));
    }
    // A store is taken before its line is installed, so a load of each line
    // waits for the installs
    for (int way = 0; way < kSetWays; ++way) {
      env.do_load(1, set_base + kWayStride * uint64_t(way));
    }
    env.wait_idle();
    const uint64_t snooped = set_base + kWayStride * uint64_t(target);
    const uint64_t filled = set_base + kWayStride * uint64_t(kSetWays);
    const uint64_t start = env.cycle() + 4;
    OpP load = env.core.load(0, filled, SIZE_8, 0);
    load->not_before = start;
    armed_op = op;
    armed_offset = offset;
    armed_fill = line_of(filled);
    armed_snooped = line_of(snooped);
    armed_start = start;
    armed = snoop;
    // The home node sends no snoop once the victim's writeback has reached
    // it, so a late snoop may never leave
    env.wait(load, 2000);
    env.wait_idle();
    const uint64_t landed = watch.granted(line_of(filled), start);
    EXPECT(env, landed != 0, "round %d: no grant of the fill seen", round);

    // The victim, from its writeback
    int victim = -1;
    uint64_t written = 0;
    for (int way = 0; way < kSetWays; ++way) {
      const uint64_t line = line_of(set_base + kWayStride * uint64_t(way));
      for (int op_wb : {REQ_WB_FULL, REQ_WB_KEEP_EXCL, REQ_WB_KEEP_SHARED}) {
        const uint64_t sent = watch.first(op_wb, line, start);
        if (sent != 0 && victim < 0) {
          victim = way;
          written = sent;
        }
      }
    }
    if (snoop) {
      // The watch keeps the last snoop of the line, which is that of an
      // earlier round when this one never left
      const PortWatch::Snoop& answer = watch.snoop(line_of(snooped));
      const bool sent = answer.sent >= start;
      const uint64_t want = env.serial.committed(snooped);
      with_data += sent && answer.answer == SRSP_ACK_DATA;
      EXPECT(env, !sent || answer.answered != 0, "round %d (offset %d): the snoop was never answered", round,
             offset);
      printf("snoop_install_set_edges: round %3d %s of way %d, %3d cycles from the fill: fill landed %llu, "
             "snoop sent %llu answered %llu with %d, way %d written back at %llu\n",
             round, op == SNP_INV ? "SNP_INV" : "SNP_SHARED", target, offset, (unsigned long long)landed,
             (unsigned long long)answer.sent, (unsigned long long)answer.answered, answer.answer, victim,
             (unsigned long long)written);
      EXPECT(env, !sent || answer.answer != SRSP_ACK_DATA || answer.data.word[0] == want,
             "round %d (offset %d): the snoop data carried 0x%llx, 0x%llx committed", round, offset,
             (unsigned long long)answer.data.word[0], (unsigned long long)want);
    }

    // Every line of the set snooped out holds its committed data in memory
    for (int way = 0; way <= kSetWays; ++way) {
      const uint64_t addr = set_base + kWayStride * uint64_t(way);
      env.home.send_snoop_to_l1(SNP_INV, line_of(addr), env.cycle());
      env.wait_idle(10000);
      const uint64_t want = env.serial.committed(addr);
      const LineData& held = env.home.memory(line_of(addr));
      EXPECT(env, held.poison == 0 && held.word[0] == want,
             "round %d (offset %d): memory of way %d holds 0x%llx with poison mask 0x%02x, 0x%llx expected", round,
             offset, way, (unsigned long long)held.word[0], held.poison, (unsigned long long)want);
    }
    ++round;
    return victim;
  };

  const int victim = run_round(0, SNP_INV, 0, false);
  printf("snoop_install_set_edges: the fill evicts way %d\n", victim);
  EXPECT(env, victim >= 0, "the fill wrote no line of the set back");
  if (victim < 0) return;

  for (int target : {victim, (victim + 3) % kSetWays}) {
    for (int op : {SNP_INV, SNP_SHARED}) {
      for (int offset = 1; offset <= kLastOffset && !Log::get().stopped(); ++offset) {
        run_round(target, op, offset, true);
      }
    }
  }

  printf("snoop_install_set_edges: %d rounds, %d snoops answered with data\n", round, with_data);
  EXPECT(env, with_data > 0, "no snoop was answered with data");
}
