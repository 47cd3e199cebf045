// =============================================================================
// retime_review_miss.cpp : second miss and snoop around a miss placement
// =============================================================================
#include <cstdio>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80e40000ull;
constexpr int kLastOffset = 6;
constexpr int kWord = 3;

uint64_t value_of(int kind, int offset) { return 0x6a00000000000000ull | uint64_t(kind) << 16 | uint64_t(offset); }

// Snoops the line out and returns the word that memory holds
uint64_t flushed_word(Env& env, uint64_t addr) {
  env.home.send_snoop_to_l1(SNP_INV, line_of(addr), env.cycle());
  env.wait_idle(10000);
  const LineData& held = env.home.memory(line_of(addr));
  return held.word[(addr % kLineBytes) / 8];
}

}  // namespace

// =============================================================================
// Second access to a line whose miss was placed the cycle before
// =============================================================================
// Thread 0 misses on a line with a load on port 0, and a second access to
// the same line is presented a swept 0 to 6 cycles later: a load of thread 1
// on port 1, a store of thread 1, or a store of thread 0. The home node
// grants a lone RD_SHARED in state S, so a store that joins the load's MSHR
// must still ask for write permission after the install. Each load is
// checked by the reference model, a later load of the word by the other
// thread must return the store's value, and once the line is snooped out
// memory must hold it. A load joining a load must not send a second read.
STV_TEST(retime_review_miss_join) {
  bring_up(env);
  PortWatch watch(env);
  env.home.config().grant_e_alone = false;
  int round = 0;

  for (int kind = 0; kind < 3; ++kind) {
    for (int offset = 0; offset <= kLastOffset && !Log::get().stopped(); ++offset) {
      const uint64_t line_addr = kBase + kLineBytes * uint64_t(round++);
      const uint64_t addr = line_addr + 8 * kWord;
      const uint64_t line = line_of(addr);
      const uint64_t value = value_of(kind, offset);
      const uint64_t start = env.cycle() + 4;

      OpP first = env.core.load(0, addr, SIZE_8, 0);
      first->not_before = start;
      OpP second;
      if (kind == 0) {
        second = env.core.load(1, line_addr + 8, SIZE_8, 1);
      } else {
        second = env.core.store(kind == 1 ? 1 : 0, addr, value);
      }
      second->not_before = start + uint64_t(offset);
      env.wait(first, 4000);
      env.wait(second, 4000);
      env.wait_idle();

      const int reads = watch.count(REQ_RD_SHARED, line, start) + watch.count(REQ_RD_UNIQUE, line, start);
      const int upgrades = watch.count(REQ_UPGRADE, line, start);
      const int gap = int(int64_t(second->first_accept) - int64_t(first->first_accept));
      if (env.opt.verbose || offset == 0)
        printf("retime_review_miss_join: kind %d, second %d cycles after the first: %d reads, %d upgrades\n", kind,
               gap, reads, upgrades);
      EXPECT(env, first->ld_rsp.status == LD_OK, "kind %d offset %d: the first load answered %s", kind, offset,
             status_name(first->ld_rsp.status));
      if (kind == 0) {
        EXPECT(env, second->ld_rsp.status == LD_OK, "kind %d offset %d: the second load answered %s", kind, offset,
               status_name(second->ld_rsp.status));
        EXPECT(env, reads == 1 && upgrades == 0,
               "loads %d cycles apart sent %d reads and %d upgrades of the line, one read expected", gap, reads,
               upgrades);
        continue;
      }

      // The store must own the line before it is written
      EXPECT(env, watch.count(REQ_RD_UNIQUE, line, start) + upgrades >= 1,
             "kind %d, store %d cycles after the load: no RD_UNIQUE or UPGRADE of the line was sent", kind, gap);
      OpP check = env.do_load(kind == 1 ? 0 : 1, addr);
      EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == value,
             "kind %d, store %d cycles after the load: a later load returned %s 0x%llx, 0x%llx stored", kind, gap,
             status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data,
             (unsigned long long)value);
      const uint64_t held = flushed_word(env, addr);
      EXPECT(env, held == value && env.serial.committed(addr) == value,
             "kind %d, store %d cycles after the load: memory holds 0x%llx, 0x%llx stored", kind, gap,
             (unsigned long long)held, (unsigned long long)value);
    }
  }
}

// =============================================================================
// Snoop of a line around an upgrade placement
// =============================================================================
// The L1 holds a line in state S, and thread 0 stores to it, so the store
// places an upgrade miss. The home node snoops the line with SNP_INV or
// SNP_SHARED a swept 0 to 6 cycles after the store is accepted, so that the
// snoop meets the placement, the cycle after it and the REQ. SNP_INV must
// reach the L1 and be answered. SNP_SHARED reaches it only when the home
// node has already granted the upgrade. A later load of the word by thread 1 must return the stored
// value, and once the line is snooped out memory must hold it.
STV_TEST(retime_review_miss_snoop) {
  bring_up(env);
  PortWatch watch(env);
  env.home.config().grant_e_alone = false;
  int round = 0;

  for (int op : {SNP_INV, SNP_SHARED}) {
    for (int offset = 0; offset <= kLastOffset && !Log::get().stopped(); ++offset) {
      const uint64_t addr = kBase + 0x8000 + kLineBytes * uint64_t(round++) + 8 * kWord;
      const uint64_t value = value_of(3 + op, offset);
      env.do_load(1, addr);
      env.wait_idle();

      const uint64_t start = env.cycle() + 4;
      OpP store = env.core.store(0, addr, value);
      store->not_before = start;
      bool snooped = false;
      env.run_until(
          [&] {
            if (!snooped && store->accepted && env.cycle() >= store->first_accept + uint64_t(offset)) {
              env.home.send_snoop_to_l1(op, line_of(addr), env.cycle());
              snooped = true;
            }
            return snooped;
          },
          4000, "the store and the snoop");
      env.wait_idle();

      const PortWatch::Snoop& answer = watch.snoop(line_of(addr));
      const bool sent = answer.sent >= start;
      const int upgrades = watch.count(REQ_UPGRADE, line_of(addr), start);
      const int uniques = watch.count(REQ_RD_UNIQUE, line_of(addr), start);
      if (env.opt.verbose || offset == 0)
        printf("retime_review_miss_snoop: %s %d cycles after the store: %s, answer %d, %d upgrades, %d RD_UNIQUE\n",
               op == SNP_INV ? "SNP_INV" : "SNP_SHARED", offset, sent ? "sent to the L1" : "not sent to the L1",
               answer.answer, upgrades, uniques);
      EXPECT(env, (sent || op == SNP_SHARED) && (!sent || answer.answered != 0),
             "snoop %d cycles after the store: sent %d, answered %llu", offset, int(sent),
             (unsigned long long)answer.answered);
      OpP check = env.do_load(1, addr);
      EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == value,
             "snoop %d cycles after the store: a later load returned %s 0x%llx, 0x%llx stored", offset,
             status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data, (unsigned long long)value);
      const uint64_t held = flushed_word(env, addr);
      EXPECT(env, held == value, "snoop %d cycles after the store: memory holds 0x%llx, 0x%llx stored", offset,
             (unsigned long long)held, (unsigned long long)value);
    }
  }
}
