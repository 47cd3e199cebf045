// =============================================================================
// copy_marked_after_clean.cpp : line marked after its clean copy let go
// =============================================================================
#include <cstdio>
#include <vector>

#include "copy_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80f00000ull;
constexpr int kLastDelay = 16;
constexpr uint64_t kMissBase = 0x81f00000ull;
constexpr int kPasses = 2;
constexpr uint64_t kStoreWritten = 3;

uint32_t err_class(uint32_t status) { return (status >> 4) & 15; }
bool err_addr_valid(uint32_t status) { return (status >> 2) & 1; }

// Written before the store, so that arming takes a single write behind it
void prepare_state(Env& env) {
  env.apb_write(reg::kIrqStatus, reg::kIrqInjDone);
  env.apb_write(reg::kInjPos, reg::inj_pos(8, 8));
}

// Armed in the middle of the copy, so the flip may land before INJ_CTRL is
// read back
void arm_state(Env& env) {
  env.apb_write(reg::kInjCtrl, reg::kInjArm | reg::inj_target(reg::kInjState) | reg::inj_flip(1));
}

}  // namespace

// =============================================================================
// Mark after the copy's CLEAN
// =============================================================================
// Thread 1 stores to dirty Y in a transaction, so the store needs a clean
// copy. The store writes W1 before the copy reads the line, and the copy
// leaves the state word alone while the store waits for it. A flipped parity
// bit is therefore armed behind the store and lands on thread 1's read of Y,
// presented a swept number of cycles later. Y's word then fails in the cycle
// before the TXS_PARITY note, before or after the copy engine has let the
// line go, and the copy's beats can leave before the flush offers the
// poisoned WB_FULL. What leaves unpoisoned must be the committed
// line, read and checked before the mark, and the poisoned WB_FULL must
// follow it after its RSP_COMP, so that memory ends poisoned. In the second
// pass four misses of thread 0 take every REQ credit and the credits are
// held from before the store, so the copy's REQ waits, and they are released
// a swept number of cycles after the note.
STV_TEST(copy_marked_after_clean) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  env.home.config().stall_max = 1;
  int round = 0;
  int marked_rounds = 0;
  int before_mark = 0;
  int after_mark = 0;
  int clean_after_mark = 0;
  int taken_over = 0;

  for (int pass = 0; pass < kPasses; ++pass) {
    for (int delay = 0; delay <= kLastDelay && !Log::get().stopped(); ++delay) {
      const uint64_t y = kBase + kLineBytes * uint64_t(2 * round);
      const uint64_t tag = uint64_t(round) << 8;
      for (int w = 0; w < 2; ++w) env.do_store(0, y + 8 * uint64_t(w), 0x2200000000000000ull | tag | uint64_t(w));
      env.do_tx(0, OP_TXSTAT);
      env.wait_idle();
      uint64_t before[kLineWords];
      for (int w = 0; w < kLineWords; ++w) before[w] = env.serial.committed(y + 8 * uint64_t(w));
      env.apb_write(reg::kErrStatus, 1);
      const uint32_t parity0 = read(env, reg::cnt_err(reg::kStateParity));

      env.do_tx(1, OP_TXBEGIN);
      const uint64_t from = env.cycle();

      // Every REQ credit taken and none returned
      std::vector<OpP> misses;
      if (pass == 1) {
        env.home.config().credit_stall = 1.0;
        for (int k = 0; k < 4; ++k)
          misses.push_back(env.core.load(0, kMissBase + 0x10000 * uint64_t(round) + kLineBytes * uint64_t(k)));
        env.run(40);
      }

      // The tracked store, then the flip on thread 1's next load of Y
      prepare_state(env);
      OpP store = env.core.store(1, y, 0x5500000000000000ull | tag);
      env.run_until([&] { return store->accepted; }, 400, "the tracked store to Y");
      env.run(kStoreWritten);
      arm_state(env);
      env.core.load(1, y, SIZE_8, 0)->not_before = env.cycle() + uint64_t(delay);
      for (int wait = 0; wait < 200 && !env.ref.thread(1).doomed; ++wait) env.run(1);
      const bool doomed = env.ref.thread(1).doomed;
      const uint64_t failed = doomed ? env.ref.thread(1).doom_cycle - 1 : 0;
      if (pass == 1) {
        env.run(uint64_t(delay));
        env.home.config().credit_stall = 0.0;
      }
      OpP close = env.core.txop(1, doomed ? OP_TXABORT : OP_TXEND);
      env.wait(close, 4000);
      for (const OpP& miss : misses) env.wait(miss, 4000);
      env.run(200);
      env.wait_idle(10000);
      const bool flipped = !(read(env, reg::kInjCtrl) & reg::kInjArm);
      env.apb_write(reg::kInjCtrl, 0);
      const uint32_t parity1 = read(env, reg::cnt_err(reg::kStateParity));
      const uint32_t status = read(env, reg::kErrStatus);
      const uint64_t logged = err_addr(env);

      // Where the copy's data left against the cycle in which Y failed
      const bool marked = parity1 > parity0 && err_addr_valid(status) && logged == y && doomed;
      const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
      const WritebackLog::Entry* full = log.first(REQ_WB_FULL, line_of(y), from);
      const char* where = flipped ? "flip elsewhere" : "not flipped";
      if (marked) {
        ++marked_rounds;
        if (!copy) {
          ++taken_over;
          where = "marked, copy taken over";
        } else if (copy->written <= failed) {
          ++before_mark;
          where = "marked, copy sent before the mark";
        } else {
          ++after_mark;
          clean_after_mark += copy->data.poison == 0;
          where = "marked, copy data sent after the mark";
        }
      }
      printf("copy_marked_after_clean: round %2d pass %d delay %2d: %s, failed %llu, WB_KEEP_EXCL %llu to %llu "
             "poison 0x%02x, WB_FULL %llu poison 0x%02x\n",
             round, pass, delay, where, (unsigned long long)failed, copy ? (unsigned long long)copy->sent : 0ull,
             copy ? (unsigned long long)copy->written : 0ull, copy ? copy->data.poison : 0,
             full ? (unsigned long long)full->sent : 0ull, full ? full->data.poison : 0);

      // Unpoisoned words of the copy are the line committed before the
      // transaction
      if (copy) {
        for (int w = 0; w < kLineWords; ++w) {
          if (copy->data.poison & (1u << w)) continue;
          EXPECT(env, copy->data.word[w] == before[w],
                 "round %d (pass %d, delay %d): the copy of Y carried 0x%llx in word %d, 0x%llx committed", round,
                 pass, delay, (unsigned long long)copy->data.word[w], w, (unsigned long long)before[w]);
        }
      }

      // A marked line leaves last as the poisoned WB_FULL, one writeback at a
      // time, and memory ends poisoned
      if (marked) {
        EXPECT(env, err_class(status) == uint32_t(reg::kStateParity), "round %d: ERR_STATUS 0x%08x", round, status);
        EXPECT(env, full && full->data.poison == 0xff,
               "round %d (pass %d, delay %d): Y left %s with poison mask 0x%02x, a poisoned WB_FULL expected", round,
               pass, delay, full ? "as WB_FULL" : "without WB_FULL", full ? full->data.poison : 0);
        EXPECT(env, !full || !copy || (copy->sent < full->sent && copy->answered != 0 && copy->answered <= full->sent),
               "round %d (pass %d, delay %d): the WB_FULL of Y in cycle %llu did not follow the RSP_COMP of its copy",
               round, pass, delay, full ? (unsigned long long)full->sent : 0ull);
        EXPECT(env, log.of(line_of(y), from).size() <= 2 && !log.overlapped(line_of(y), from),
               "round %d (pass %d, delay %d): %zu writebacks of Y, or two in flight at once", round, pass, delay,
               log.of(line_of(y), from).size());
        EXPECT(env, env.home.memory(line_of(y)).poison == 0xff,
               "round %d (pass %d, delay %d): memory of Y has poison mask 0x%02x, 0xff expected", round, pass, delay,
               env.home.memory(line_of(y)).poison);
      }
      ++round;
    }
  }

  printf("copy_marked_after_clean: %d rounds, %d marked: copy sent before the mark %d, copy data sent after it %d "
         "(%d with no word poisoned), taken over by the WB_FULL %d\n",
         round, marked_rounds, before_mark, after_mark, clean_after_mark, taken_over);
  EXPECT(env, clean_after_mark > 0, "no round sent the copy's data of Y unpoisoned after the mark");
}
