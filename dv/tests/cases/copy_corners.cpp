// =============================================================================
// copy_corners.cpp : clean copies meeting aborts, errors and evictions
// =============================================================================
#include <functional>
#include <vector>

#include "copy_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kAbortBase = 0x803c0000ull;
constexpr uint64_t kErrorBase = 0x803d0000ull;
constexpr uint64_t kMarkBase = 0x803e0000ull;
constexpr uint64_t kWaitBase = 0x80400000ull;
constexpr uint64_t kEvictBase = 0x80500000ull;
constexpr uint64_t kRaceBase = 0x803f0000ull;
constexpr int kPoisonWord = 3;
constexpr uint64_t kStoreWritten = 3;
constexpr uint64_t kSpareOffset = 0x4000;
constexpr int kAbortDelays[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 14, 16, 20, 24, 32, 48};
constexpr int kWaitDelays[] = {0, 1, 2, 4, 8, 16, 40, 100};
constexpr int kReleaseDelays[] = {0, 1, 2, 4, 8, 16, 32, 64, 128, 256};
constexpr int kCompDelayMax = 24;

uint32_t err_class(uint32_t status) { return (status >> 4) & 15; }
bool err_addr_valid(uint32_t status) { return (status >> 2) & 1; }

// First words of the line dirty in the L1, with committed data
void make_dirty(Env& env, uint64_t line, uint64_t tag, int words = 2) {
  for (int w = 0; w < words; ++w) env.do_store(0, line + 8 * uint64_t(w), 0x2200000000000000ull | tag | uint64_t(w));
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
}

// Every word of a writeback against the serial image
void check_sent(Env& env, const WritebackLog::Entry& sent, uint64_t line, uint8_t poison, const char* what) {
  EXPECT(env, sent.data.poison == poison, "%s of line 0x%llx left with poison mask 0x%02x, 0x%02x expected", what,
         (unsigned long long)line, sent.data.poison, poison);
  for (int w = 0; w < kLineWords; ++w) {
    if (poison & (1u << w)) continue;
    const uint64_t want = env.serial.committed(line + 8 * uint64_t(w));
    EXPECT(env, sent.data.word[w] == want, "%s of line 0x%llx carried 0x%llx in word %d, 0x%llx committed", what,
           (unsigned long long)line, (unsigned long long)sent.data.word[w], w, (unsigned long long)want);
  }
}

// Snooped out, the line's words in memory hold the serial image
void check_memory_line(Env& env, uint64_t line, uint8_t poison, const char* label, int round) {
  env.home.send_snoop_to_l1(SNP_INV, line_of(line), env.cycle());
  env.wait_idle(10000);
  const LineData& held = env.home.memory(line_of(line));
  EXPECT(env, held.poison == poison, "round %d (%s): memory of line 0x%llx has poison mask 0x%02x, 0x%02x expected",
         round, label, (unsigned long long)line, held.poison, poison);
  for (int w = 0; w < kLineWords; ++w) {
    if (poison & (1u << w)) continue;
    const uint64_t want = env.serial.committed(line + 8 * uint64_t(w));
    EXPECT(env, held.word[w] == want, "round %d (%s): memory word %d of line 0x%llx holds 0x%llx, 0x%llx expected",
           round, label, w, (unsigned long long)line, (unsigned long long)held.word[w], (unsigned long long)want);
  }
}

// Thread 0 loads the first two words of the line and finds them committed
void check_committed_words(Env& env, uint64_t line, int round, const char* label, int delay) {
  for (int w = 0; w < 2; ++w) {
    OpP load = env.do_load(0, line + 8 * uint64_t(w));
    const uint64_t want = env.serial.committed(line + 8 * uint64_t(w));
    EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
           "round %d (%s, delay %d): load of word %d of Y returned %s 0x%llx, 0x%llx expected", round, label, delay,
           w, status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
  }
}

// A transaction of the thread that stores to the line commits
void check_next_transaction(Env& env, int thread, uint64_t line, uint64_t value, int round) {
  env.do_tx(thread, OP_TXBEGIN);
  env.do_store(thread, line, value);
  OpP end = env.do_tx(thread, OP_TXEND);
  EXPECT(env, end->done, "round %d: the next TXEND of thread %d was not answered", round, thread);
  EXPECT(env, !end->done || end->tx_rsp.status == TX_OK, "round %d: the next transaction of thread %d ended with %d",
         round, thread, end->tx_rsp.status);
}

// Snoop data of dirty lines from `base` spends every WDAT credit that the L1
// holds, and the home node returns none until release_wdat_credits
bool spend_wdat_credits(Env& env, uint64_t base, uint64_t tag) {
  const int lines = (env.home.config().wdat_credits + 1) / 2;
  for (int k = 0; k < lines; ++k) make_dirty(env, base + kLineBytes * uint64_t(k), tag | 0x80 | uint64_t(k));
  env.home.config().hold_wdat_credits = true;
  for (int k = 0; k < lines; ++k)
    env.home.send_snoop_to_l1(SNP_INV, line_of(base + kLineBytes * uint64_t(k)), env.cycle());
  return env.run_until([&] { return env.home.l1_credits(1) == 0; }, 400, "the L1's WDAT credits spent");
}

void release_wdat_credits(Env& env) { env.home.config().hold_wdat_credits = false; }

// Sixteen dirty lines, one per set from `base`, whose copies for thread 0
// take every writeback entry while their RSP_COMP is held
bool fill_writeback_buffer(Env& env, WritebackLog& log, uint64_t base, uint64_t tag) {
  for (int k = 0; k < kWbEntries; ++k)
    env.do_store(0, base + kLineBytes * uint64_t(k), 0x1100000000000000ull | tag | uint64_t(k));
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
  hold_writebacks(env);
  env.do_tx(0, OP_TXBEGIN);
  for (int k = 0; k < kWbEntries; ++k)
    env.core.store(0, base + kLineBytes * uint64_t(k) + 8, 0x3300000000000000ull | tag | uint64_t(k));
  const bool full = env.run_until([&] { return log.outstanding() == kWbEntries; }, 4000, "a full writeback buffer");
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "thread 0's sixteen copies ended with %d", end->tx_rsp.status);
  return full;
}

}  // namespace

// =============================================================================
// Abort after the copy started
// =============================================================================
// Thread 1's tracked store to dirty Y needs a clean copy, and thread 1 aborts
// a swept number of cycles after the store is accepted: by TXABORT, by
// TXABORT with every writeback RSP_COMP held until it is answered, or by a
// snoop of line Z that thread 1 has read. Whatever the copy has reached, what
// leaves carries the committed data, Y then reads as committed and the
// thread's next transaction commits. TXABORT waits behind the parked store,
// so only the snoop can abort the thread before the copy has been read out.
// The ports cannot tell a copy taken by the engine before the abort from one
// that should have been cancelled, so a WB_KEEP_EXCL sent after the abort is
// counted and its data checked, but not judged.
STV_TEST(copy_abort_started) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  enum { kFast, kHeld, kSnoop };
  const char* kPass[] = {"TXABORT", "held", "snoop"};
  enum { kCancelled, kDone, kWaiting, kWriting, kLate };
  const char* kClass[] = {"cancelled", "done before the abort", "waiting for RSP_COMP at the abort",
                          "sending data at the abort", "sent after the abort"};
  int classes[5] = {0, 0, 0, 0, 0};
  int round = 0;

  for (int pass : {kFast, kHeld, kSnoop}) {
    for (int delay : kAbortDelays) {
      if (Log::get().stopped()) break;
      const uint64_t y = kAbortBase + kLineBytes * uint64_t(round);
      const uint64_t z = y + 0x8000;
      const uint64_t tag = uint64_t(round) << 8;
      make_dirty(env, y, tag);
      const uint64_t from = env.cycle();

      // Tracked store to Y, then the abort
      if (pass == kHeld) hold_writebacks(env);
      env.do_tx(1, OP_TXBEGIN);
      if (pass == kSnoop) env.do_load(1, z);
      OpP store = env.core.store(1, y, 0x5500000000000000ull | tag);
      env.run_until([&] { return store->accepted; }, 200, "the tracked store to Y");
      env.run(uint64_t(delay));
      OpP abort;
      uint64_t aborted = 0;
      if (pass == kSnoop) {
        env.home.send_snoop_to_l1(SNP_INV, line_of(z), env.cycle());
        env.run_until([&] { return env.ref.thread(1).doomed; }, 400, "the abort by the snoop of Z");
        aborted = env.ref.thread(1).doom_cycle;
      }
      abort = env.core.txop(1, OP_TXABORT);
      env.wait(abort, 4000);
      EXPECT(env, abort->tx_rsp.status == TX_ABORTED, "round %d (%s, delay %d): TXABORT answered %d", round,
             kPass[pass], delay, abort->tx_rsp.status);
      if (pass != kSnoop) aborted = abort->done_cycle;
      env.run(20);
      if (pass == kHeld) release_writebacks(env);
      env.wait_idle(10000);

      // How far the copy had gone when the abort took effect
      const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
      const int kind = !copy                      ? kCancelled
                       : copy->sent >= aborted    ? kLate
                       : copy->written >= aborted ? kWriting
                       : copy->answered > aborted ? kWaiting
                                                  : kDone;
      ++classes[kind];
      printf("copy_abort_started: round %2d %-7s delay %2d: abort in cycle %llu, copy %s (sent %llu, written %llu, "
             "answered %llu)\n",
             round, kPass[pass], delay, (unsigned long long)aborted, kClass[kind],
             copy ? (unsigned long long)copy->sent : 0ull, copy ? (unsigned long long)copy->written : 0ull,
             copy ? (unsigned long long)copy->answered : 0ull);

      // Only committed data leaves, at most once
      EXPECT(env, log.of(line_of(y), from).size() <= 1 && !log.first(REQ_WB_FULL, line_of(y), from),
             "round %d (%s, delay %d): %zu writebacks of Y after the abort", round, kPass[pass], delay,
             log.of(line_of(y), from).size());
      if (copy) check_sent(env, *copy, y, 0, "the copy");

      // Y reads as committed, and the thread runs again
      check_committed_words(env, y, round, kPass[pass], delay);
      check_next_transaction(env, 1, y, 0x6600000000000000ull | tag, round);
      check_memory_line(env, y, 0, kPass[pass], round);
      ++round;
    }
  }

  printf("copy_abort_started:");
  for (int k = 0; k < 5; ++k) printf(" %s %d%s", kClass[k], classes[k], k < 4 ? "," : "\n");
  EXPECT(env, classes[kWaiting] > 0, "no round aborted thread 1 while its copy of Y waited for RSP_COMP");
  EXPECT(env, classes[kWriting] + classes[kLate] > 0,
         "no round aborted thread 1 before its copy of Y had sent its data");
}

// =============================================================================
// Uncorrectable word found by the copy
// =============================================================================
// Word 3 of dirty Y holds a double-bit error when thread 1's tracked store
// needs the copy, so the copy engine is the first to read it. The copy must
// carry word 3 poisoned and every other word committed, DATA_UE must be
// logged with the word's address, and the word stays poisoned in place
// unless the store itself replaces it. The line is outside every write set
// until the store is performed, so thread 1 commits.
STV_TEST(copy_data_error) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  env.ref.provoked.ecc = true;
  env.ref.provoked.poison = true;
  int round = 0;

  for (int store_word : {0, kPoisonWord, 7}) {
    if (Log::get().stopped()) break;
    const uint64_t y = kErrorBase + kLineBytes * uint64_t(round);
    const uint64_t tag = uint64_t(round) << 8;
    const uint64_t bad = y + 8 * kPoisonWord;

    // Dirty Y with a double-bit error in word 3
    make_dirty(env, y, tag, kLineWords);
    if (!arm(env, reg::kInjData, 3, 5, 40)) return;
    env.do_store(0, bad, 0x2a2a000000000000ull | tag);
    if (!injected(env)) return;
    env.do_tx(0, OP_TXSTAT);
    env.wait_idle();
    env.apb_write(reg::kErrStatus, 1);
    const uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));
    const uint64_t from = env.cycle();

    // Tracked store that needs the copy
    env.do_tx(1, OP_TXBEGIN);
    env.do_store(1, y + 8 * uint64_t(store_word), 0x5500000000000000ull | tag);
    env.run_until([&] { return log.first(REQ_WB_KEEP_EXCL, line_of(y), from) != nullptr; }, 2000,
                  "the copy of Y");
    env.run(100);
    const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
    if (!copy) break;
    EXPECT(env, copy->written != 0, "round %d: the copy of Y sent no data", round);
    check_sent(env, *copy, y, uint8_t(1u << kPoisonWord), "the copy");
    EXPECT(env, log.of(line_of(y), from).size() == 1, "round %d: %zu writebacks of Y before thread 1 ended", round,
           log.of(line_of(y), from).size());

    // DATA_UE with the word's address
    const uint32_t ue1 = read(env, reg::cnt_err(reg::kDataUe));
    const uint32_t status = read(env, reg::kErrStatus);
    const uint64_t logged = err_addr(env);
    printf("copy_data_error: round %d, store to word %d: copy sent %llu with poison mask 0x%02x, DATA_UE +%u, "
           "ERR_STATUS 0x%08x address 0x%llx\n",
           round, store_word, (unsigned long long)copy->sent, copy->data.poison, ue1 - ue0, status,
           (unsigned long long)logged);
    EXPECT(env, ue1 == ue0 + 1, "round %d: CNT_ERR_DATA_UE rose by %u when the copy read Y, 1 expected", round,
           ue1 - ue0);
    EXPECT(env, (status & 1) && err_class(status) == uint32_t(reg::kDataUe) && err_addr_valid(status) && logged == bad,
           "round %d: ERR_STATUS 0x%08x address 0x%llx, DATA_UE at 0x%llx expected", round, status,
           (unsigned long long)logged, (unsigned long long)bad);

    // Thread 1 commits, word 3 poisoned unless it was stored
    OpP end = env.do_tx(1, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_OK, "round %d: thread 1 ended with %d cause %s, a commit expected", round,
           end->tx_rsp.status, cause_name(end->tx_rsp.cause));
    const bool replaced = store_word == kPoisonWord && end->tx_rsp.status == TX_OK;
    OpP load = env.do_load(0, bad);
    EXPECT(env, load->ld_rsp.status == (replaced ? LD_OK : LD_POISON),
           "round %d: load of word 3 after the copy returned %s, %s expected", round, status_name(load->ld_rsp.status),
           replaced ? "LD_OK" : "LD_POISON");
    const uint32_t ue2 = read(env, reg::cnt_err(reg::kDataUe));
    EXPECT(env, ue2 == ue1, "round %d: CNT_ERR_DATA_UE rose by %u more on a load of the word the copy poisoned", round,
           ue2 - ue1);
    check_memory_line(env, y, replaced ? 0 : uint8_t(1u << kPoisonWord), "data error", round);
    const uint32_t ue3 = read(env, reg::cnt_err(reg::kDataUe));
    EXPECT(env, ue3 == ue2, "round %d: CNT_ERR_DATA_UE rose by %u more when the snoop read the poisoned word", round,
           ue3 - ue2);
    ++round;
  }
}

// =============================================================================
// Line marked in error around its copy
// =============================================================================
// Thread 1 reads dirty Y and then stores to it, so the store needs a clean
// copy. A flipped parity bit goes into Y's state word, either with the read's
// R1 update or, in the second pass, with a read of Y that follows the store
// by a swept number of cycles. A swept number of cycles after the store,
// thread 1's TXABORT, or a snoop of line Z that it has read, clears R1 on Y,
// so the flash finds the upset and marks Y. Once marked, Y
// must leave only as a WB_FULL with every word poisoned, and a copy sent
// before the mark is a writeback of its own. The mark is taken to be the
// cycle of the TXABORT response or of the abort note. In the second pass the
// L1 spends its WDAT credits on snoop data of two other dirty lines, and the
// home node returns them only with thread 1's abort note, so the copy's last
// beat leaves after the mark while its RSP_COMP is still outstanding.
STV_TEST(copy_marked_line) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  enum { kAtRead, kAtNext, kSnoop };
  const char* kPass[] = {"flip at read", "read after", "snoop"};
  int round = 0;
  int at_abort = 0;
  int under_way = 0;
  int before = 0;
  int elsewhere = 0;
  int unmarked = 0;

  // WDAT credits back with the abort note
  bool beats_held = false;
  OpP abort;
  const std::function<void(uint64_t)> log_cycle = watch.each_cycle;
  watch.each_cycle = [&](uint64_t c) {
    log_cycle(c);
    if (beats_held && (env.ref.thread(1).doomed || (abort && abort->done))) {
      release_wdat_credits(env);
      beats_held = false;
    }
  };

  for (int pass : {kAtRead, kAtNext, kSnoop}) {
    for (int delay : kAbortDelays) {
      if (Log::get().stopped()) break;
      const uint64_t y = kMarkBase + kLineBytes * uint64_t(2 * round);
      const uint64_t z = y + 0x8000;
      const uint64_t tag = uint64_t(round) << 8;
      make_dirty(env, y, tag);
      env.apb_write(reg::kErrStatus, 1);
      const uint32_t parity0 = read(env, reg::cnt_err(reg::kStateParity));
      abort = nullptr;
      if (pass == kAtNext) {
        if (!spend_wdat_credits(env, y + kSpareOffset, tag)) return;
        beats_held = true;
      }

      // R1 on Y, with the flip on that update or on the next one
      env.do_tx(1, OP_TXBEGIN);
      if (pass == kSnoop) env.do_load(1, z);
      if (pass == kAtRead && !arm(env, reg::kInjState, 1, 8, 8)) return;
      if (pass != kAtNext) env.do_load(1, y);
      if (pass == kSnoop && !arm(env, reg::kInjState, 1, 8, 8)) return;
      const uint64_t from = env.cycle();

      // Tracked store to Y, then the abort
      OpP store = env.core.store(1, y, 0x5500000000000000ull | tag);
      env.run_until([&] { return store->accepted; }, 200, "the tracked store to Y");
      if (pass == kAtNext) {
        // The store writes W1 before its copy reads the line and the copy
        // leaves the state word alone, so the flip is armed behind the store
        // and lands on thread 1's read of Y
        env.run(kStoreWritten);
        if (!arm(env, reg::kInjState, 1, 8, 8)) return;
        OpP read_y = env.core.load(1, y);
        read_y->not_before = env.cycle() + uint64_t(delay);
        env.wait(read_y, 400);
      } else {
        env.run(uint64_t(delay));
      }
      const bool doomed_first = env.ref.thread(1).doomed;
      uint64_t mark = doomed_first ? env.ref.thread(1).doom_cycle : 0;
      if (pass == kSnoop && !doomed_first) {
        env.home.send_snoop_to_l1(SNP_INV, line_of(z), env.cycle());
        env.run_until([&] { return env.ref.thread(1).doomed; }, 400, "the abort by the snoop of Z");
        mark = env.ref.thread(1).doom_cycle;
      }
      abort = env.core.txop(1, OP_TXABORT);
      env.wait(abort, 4000);
      if (mark == 0) mark = abort->done_cycle;
      env.run(200);
      env.wait_idle(10000);
      const uint32_t parity1 = read(env, reg::cnt_err(reg::kStateParity));
      const uint32_t status = read(env, reg::kErrStatus);
      const uint64_t logged = err_addr(env);
      const bool flipped = !(read(env, reg::kInjCtrl) & reg::kInjArm);
      env.apb_write(reg::kInjCtrl, 0);

      // Where the mark fell
      const bool marked = parity1 > parity0 && err_addr_valid(status) && logged == y;
      const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
      const WritebackLog::Entry* full = log.first(REQ_WB_FULL, line_of(y), from);
      const char* where = "not marked";
      if (parity1 > parity0 && !marked) {
        ++elsewhere;
        where = "another line marked";
      } else if (!marked) {
        unmarked += flipped;
      } else if (doomed_first) {
        ++before;
        where = "marked before the abort";
      } else {
        ++at_abort;
        where = "marked by the abort flash";
      }

      // A state word is checked as it is written, so the upset usually dooms
      // the transaction at once. Either mark counts if the copy's data was
      // still to leave.
      under_way += marked && copy && copy->written >= mark;
      printf("copy_marked_line: round %2d %-12s delay %2d: %s (log 0x%llx), mark %llu, WB_KEEP_EXCL %llu to %llu "
             "poison 0x%02x answered %llu, WB_FULL %llu poison 0x%02x\n",
             round, kPass[pass], delay, where, (unsigned long long)logged, (unsigned long long)mark,
             copy ? (unsigned long long)copy->sent : 0ull, copy ? (unsigned long long)copy->written : 0ull,
             copy ? copy->data.poison : 0, copy ? (unsigned long long)copy->answered : 0ull,
             full ? (unsigned long long)full->sent : 0ull, full ? full->data.poison : 0);

      // Once marked, only a poisoned WB_FULL
      if (marked) {
        EXPECT(env, err_class(status) == uint32_t(reg::kStateParity), "round %d (delay %d): ERR_STATUS 0x%08x", round,
               delay, status);
        EXPECT(env, !copy || copy->sent <= mark,
               "round %d (%s, delay %d): WB_KEEP_EXCL of Y sent in cycle %llu, after the mark in cycle %llu", round,
               kPass[pass], delay, copy ? (unsigned long long)copy->sent : 0ull, (unsigned long long)mark);
        EXPECT(env, full && full->data.poison == 0xff,
               "round %d (%s, delay %d): Y left %s with poison mask 0x%02x, a poisoned WB_FULL expected", round,
               kPass[pass], delay, full ? "as WB_FULL" : "without WB_FULL", full ? full->data.poison : 0);
        EXPECT(env, !full || !copy || copy->sent < full->sent,
               "round %d (%s, delay %d): WB_KEEP_EXCL of Y after its WB_FULL", round, kPass[pass], delay);
        EXPECT(env, log.of(line_of(y), from).size() <= 2 && !log.overlapped(line_of(y), from),
               "round %d (%s, delay %d): %zu writebacks of Y, or two in flight at once", round, kPass[pass], delay,
               log.of(line_of(y), from).size());
      }
      if (copy) check_sent(env, *copy, y, 0, "the copy");

      check_next_transaction(env, 1, y + kLineBytes, 0x6600000000000000ull | tag, round);

      // An upset that no flash found would be met by the snoop, so only a
      // round whose flip never landed is snooped out
      if (!flipped) check_memory_line(env, y, 0, "not flipped", round);
      ++round;
    }
  }

  printf("copy_marked_line: marked by the abort flash %d (copy data still to leave %d), marked before the abort %d, "
         "another line marked %d, flipped and not marked %d\n",
         at_abort, under_way, before, elsewhere, unmarked);
  EXPECT(env, under_way > 0, "no round marked Y before its copy had sent its data");
}

// =============================================================================
// Mark meeting the copy's RSP_COMP
// =============================================================================
// Thread 1's tracked store to dirty Y takes a clean copy whose RSP_COMP is
// held. Once that answer is held, thread 1 reads Y and its R1 write
// takes a state-word flip, so Y is marked. The RSP_COMP is released a swept
// number of cycles after the abort note, so it reaches the writeback buffer
// before, in and after the cycle in which the flush offers Y's poisoned
// WB_FULL. In every round Y must leave as that WB_FULL after the copy.
STV_TEST(copy_marked_comp_race) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  int marked_rounds = 0;
  int rounds = 0;

  for (int delay = 0; delay <= kCompDelayMax; ++delay) {
    if (Log::get().stopped()) break;
    const int round = delay;
    const uint64_t y = kRaceBase + kLineBytes * uint64_t(2 * round);
    const uint64_t tag = uint64_t(round) << 8;
    make_dirty(env, y, tag);
    env.apb_write(reg::kErrStatus, 1);
    const uint32_t parity0 = read(env, reg::cnt_err(reg::kStateParity));
    const uint64_t from = env.cycle();

    // Copy sent with its RSP_COMP held
    hold_writebacks(env);
    env.do_tx(1, OP_TXBEGIN);
    env.do_store(1, y, 0x5500000000000000ull | tag);
    if (!env.run_until(
            [&] {
              const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
              return copy && copy->written != 0 && env.home.held_answers(copy->id) > 0;
            },
            400, "the held RSP_COMP of the copy of Y"))
      break;

    // Read of Y with the flip, then the RSP_COMP
    if (!arm(env, reg::kInjState, 1, 8, 8)) return;
    OpP read_y = env.core.load(1, y);
    if (!env.run_until([&] { return env.ref.thread(1).doomed; }, 400, "the abort note of the mark of Y")) break;
    const uint64_t mark = env.ref.thread(1).doom_cycle;
    env.run(uint64_t(delay));
    release_writebacks(env);
    env.wait(read_y, 400);
    OpP abort = env.do_tx(1, OP_TXABORT);
    env.run(200);
    env.wait_idle(10000);
    env.apb_write(reg::kInjCtrl, 0);

    const uint32_t parity1 = read(env, reg::cnt_err(reg::kStateParity));
    const uint32_t status = read(env, reg::kErrStatus);
    const uint64_t logged = err_addr(env);
    const bool marked = parity1 > parity0 && err_addr_valid(status) && logged == y;
    const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
    const WritebackLog::Entry* full = log.first(REQ_WB_FULL, line_of(y), from);
    marked_rounds += marked;
    ++rounds;
    printf("copy_marked_comp_race: round %2d delay %2d: %s, note %llu, WB_KEEP_EXCL %llu answered %llu, "
           "WB_FULL %llu poison 0x%02x\n",
           round, delay, marked ? "marked" : "not marked", (unsigned long long)mark,
           copy ? (unsigned long long)copy->sent : 0ull, copy ? (unsigned long long)copy->answered : 0ull,
           full ? (unsigned long long)full->sent : 0ull, full ? full->data.poison : 0);

    EXPECT(env, abort->tx_rsp.status == TX_ABORTED, "round %d: TXABORT after the mark returned %d", round,
           abort->tx_rsp.status);
    EXPECT(env, marked, "round %d (delay %d): Y was not logged with a state-word error (ERR_STATUS 0x%08x, address "
           "0x%llx)", round, delay, status, (unsigned long long)logged);
    EXPECT(env, copy != nullptr, "round %d (delay %d): no WB_KEEP_EXCL of Y", round, delay);
    EXPECT(env, full && full->data.poison == 0xff,
           "round %d (delay %d): Y left %s with poison mask 0x%02x, a poisoned WB_FULL expected", round, delay,
           full ? "as WB_FULL" : "without WB_FULL", full ? full->data.poison : 0);
    EXPECT(env, !full || !copy || (copy->answered != 0 && copy->answered <= full->sent),
           "round %d (delay %d): WB_FULL of Y sent before the RSP_COMP of its copy", round, delay);
    EXPECT(env, log.of(line_of(y), from).size() == 2 && !log.overlapped(line_of(y), from),
           "round %d (delay %d): %zu writebacks of Y, or two in flight at once", round, delay,
           log.of(line_of(y), from).size());
    if (copy) check_sent(env, *copy, y, 0, "the copy");

    check_next_transaction(env, 1, y + kLineBytes, 0x6600000000000000ull | tag, round);
    check_memory_line(env, y, 0xff, "after the mark", round);
  }

  printf("copy_marked_comp_race: %d rounds, %d marked after the copy's beats\n", rounds, marked_rounds);
  EXPECT(env, rounds == kCompDelayMax + 1, "only %d of %d rounds ran", rounds, kCompDelayMax + 1);
}

// =============================================================================
// Abort while the copy request waits
// =============================================================================
// Sixteen copies of thread 0 take every writeback entry and their RSP_COMP is
// held, so the copy for thread 1's tracked store to dirty Y has read its line
// and waits for an entry. A swept number of cycles later thread 1 presents
// TXABORT, or is aborted by a snoop of line Z that it has read, or by a plain
// store of thread 0 to Z. The store waits for the copy in the store data
// buffer, so TXABORT is answered while the copy waits, as the other two aborts
// are. After each of them the copy is still sent, once, with the committed
// data, and Y stays valid, clean and exclusive: its words load as committed
// and the thread's next tracked store to it sends no request of Y. Memory
// ends with the committed image.
STV_TEST(copy_wait_abort) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  enum { kTxabort, kSnoop, kSibling };
  const char* kHow[] = {"TXABORT", "snoop", "sibling"};
  const int kCause[] = {CAUSE_EXPLICIT, CAUSE_CONFLICT_EXT, CAUSE_CONFLICT_SIB};
  int round = 0;
  int reached[3] = {0, 0, 0};

  for (int how : {kTxabort, kSnoop, kSibling}) {
    for (int delay : kWaitDelays) {
      if (Log::get().stopped()) break;
      const uint64_t base = kWaitBase + 0x1000 * uint64_t(round);
      const uint64_t y = base + 0x800;
      const uint64_t z = base + 0xc00;
      const uint64_t tag = uint64_t(round) << 8;
      make_dirty(env, y, tag);
      const uint64_t from = env.cycle();

      // Z read, writeback buffer full
      env.do_tx(1, OP_TXBEGIN);
      env.do_load(1, z);
      const bool full = fill_writeback_buffer(env, log, base, tag);

      // Tracked store to Y waits for an entry
      OpP store = env.core.store(1, y, 0x5500000000000000ull | tag);
      env.run_until([&] { return store->accepted; }, 200, "the tracked store to Y");
      env.run(uint64_t(delay));
      OpP abort;
      if (how == kTxabort) {
        abort = env.core.txop(1, OP_TXABORT);
      } else if (how == kSnoop) {
        env.home.send_snoop_to_l1(SNP_INV, line_of(z), env.cycle());
      } else {
        env.core.store(0, z, 0x7700000000000000ull | tag);
      }
      env.run(200);

      // The abort landed while the buffer was still full
      const bool aborted = how == kTxabort ? abort->done : env.ref.thread(1).doomed;
      const bool waiting = full && log.outstanding() == kWbEntries && log.of(line_of(y), from).empty();
      reached[how] += aborted && waiting;
      release_writebacks(env);
      if (how == kTxabort) {
        env.wait(abort, 4000);
      } else {
        abort = env.do_tx(1, OP_TXABORT);
      }
      EXPECT(env, abort->tx_rsp.status == TX_ABORTED && abort->tx_rsp.cause == kCause[how],
             "round %d (%s, delay %d): thread 1 closed with %d cause %s", round, kHow[how], delay,
             abort->tx_rsp.status, cause_name(abort->tx_rsp.cause));
      env.wait_idle(10000);

      const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
      printf("copy_wait_abort: round %2d %-7s delay %3d: %s while the copy waited, WB_KEEP_EXCL of Y %llu\n", round,
             kHow[how], delay, aborted && waiting ? "aborted" : "not aborted",
             copy ? (unsigned long long)copy->sent : 0ull);
      if (aborted && waiting) {
        EXPECT(env, copy != nullptr && log.of(line_of(y), from).size() == 1,
               "round %d (%s, delay %d): %zu writebacks of Y, the one WB_KEEP_EXCL of the copy that had read Y "
               "expected",
               round, kHow[how], delay, log.of(line_of(y), from).size());
      }
      EXPECT(env, !log.overlapped(line_of(y), from), "round %d: two writebacks of Y in flight at once", round);
      if (copy) check_sent(env, *copy, y, 0, "the copy");

      // Y left clean and exclusive by the copy of an aborted store
      const bool kept = aborted && waiting;
      if (kept) check_committed_words(env, y, round, kHow[how], delay);
      const uint64_t next = env.cycle();
      check_next_transaction(env, 1, y, 0x6600000000000000ull | tag, round);
      if (kept) {
        EXPECT(env, watch.reads(line_of(y), next) == 0 && log.of(line_of(y), next).empty(),
               "round %d (%s, delay %d): the next tracked store to Y sent %d reads and %zu writebacks of Y, none "
               "expected for a clean exclusive line",
               round, kHow[how], delay, watch.reads(line_of(y), next), log.of(line_of(y), next).size());
      }
      check_memory_line(env, y, 0, kHow[how], round);
      ++round;
    }
  }

  printf("copy_wait_abort: aborted while the copy waited in %d TXABORT, %d snoop and %d sibling rounds\n",
         reached[kTxabort], reached[kSnoop], reached[kSibling]);
  EXPECT(env, reached[kTxabort] > 0, "no TXABORT took effect while the copy of Y waited for a writeback entry");
  EXPECT(env, reached[kSnoop] > 0, "no snoop abort took effect while the copy of Y waited for a writeback entry");
  EXPECT(env, reached[kSibling] > 0, "no sibling abort took effect while the copy of Y waited for a writeback entry");
}

// =============================================================================
// Eviction while the copy waits
// =============================================================================
// As in copy_wait_abort the copy for thread 1's tracked store to dirty Y has
// read its line and waits for a writeback entry. Sixteen loads then miss into
// Y's set, and the held RSP_COMPs are released a swept number of cycles later.
// Y must not be evicted while its copy waits or is under way, so Y's first
// writeback is its one WB_KEEP_EXCL, with the committed data. The victim
// choice does not skip Y, so an install whose choice falls on Y asks again
// until the choice moves or the copy has finished, and the installs into the
// set behind it wait too. Fills that chose other ways are answered while the
// copy waits, some round must hold a granted fill until the copy has left,
// and every fill is answered in the end. Thread 1 commits, and memory ends
// with the committed image.
STV_TEST(copy_wait_evict) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  int round = 0;
  int answered_while_waiting = 0;
  int held_behind_copy = 0;

  for (int delay : kReleaseDelays) {
    if (Log::get().stopped()) break;
    const uint64_t base = kEvictBase + 0x1000 * uint64_t(round);
    const uint64_t y = base + 0x800;
    const uint64_t tag = uint64_t(round) << 8;
    make_dirty(env, y, tag);
    const uint64_t from = env.cycle();

    // Writeback buffer full, tracked store to Y waits
    env.do_tx(1, OP_TXBEGIN);
    fill_writeback_buffer(env, log, base, tag);
    OpP store = env.core.store(1, y, 0x5500000000000000ull | tag);
    env.run_until([&] { return store->accepted; }, 200, "the tracked store to Y");
    env.run(8);

    // Fills into Y's set, then the entries free up
    std::vector<OpP> fills;
    const uint64_t asked = env.cycle();
    for (int k = 1; k <= 2 * kWays; ++k) fills.push_back(env.core.load(0, y + uint64_t(k) * kWayStride));
    env.run(uint64_t(delay));
    const bool waiting = log.outstanding() == kWbEntries && log.of(line_of(y), from).empty();
    int early = 0;
    for (const OpP& fill : fills) early += fill->done;
    const uint64_t released = env.cycle();
    release_writebacks(env);
    env.run_until([&] { return all_done(fills); }, 8000, "the fills into Y's set");
    env.run_until(
        [&] {
          const WritebackLog::Entry* sent_copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
          return sent_copy && sent_copy->written != 0;
        },
        400, "the data of Y's copy");
    if (const WritebackLog::Entry* sent_copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from))
      check_sent(env, *sent_copy, y, 0, "the copy");
    OpP end = env.do_tx(1, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_OK, "round %d (delay %d): thread 1 ended with %d cause %s", round, delay,
           end->tx_rsp.status, cause_name(end->tx_rsp.cause));
    env.wait_idle(10000);

    // Y's writebacks: the copy first, once
    const std::vector<const WritebackLog::Entry*> sent = log.of(line_of(y), from);
    const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
    const WritebackLog::Entry* evicted = log.first(REQ_WB_FULL, line_of(y), from);
    int stuck = 0;
    int copies = 0;
    for (int k = 0; k < 2 * kWays; ++k) {
      const uint64_t granted = watch.granted(line_of(y + uint64_t(k + 1) * kWayStride), asked);
      stuck += copy && granted != 0 && granted < released && fills[k]->done_cycle > copy->sent;
    }
    for (const WritebackLog::Entry* entry : sent) copies += entry->op == REQ_WB_KEEP_EXCL;
    if (waiting) {
      answered_while_waiting += early;
      held_behind_copy += stuck > 0;
    }
    printf("copy_wait_evict: round %2d release delay %3d: %s, %d fills answered before the release in cycle %llu, "
           "%d granted before it and answered after the copy, WB_KEEP_EXCL %llu, WB_FULL %llu, %zu writebacks\n",
           round, delay, waiting ? "copy waited" : "copy did not wait", early, (unsigned long long)released, stuck,
           copy ? (unsigned long long)copy->sent : 0ull, evicted ? (unsigned long long)evicted->sent : 0ull,
           sent.size());
    EXPECT(env, copy && !sent.empty() && sent.front() == copy && copies == 1,
           "round %d (delay %d): Y's writebacks did not start with its one WB_KEEP_EXCL (%zu writebacks, first op %d)",
           round, delay, sent.size(), sent.empty() ? -1 : sent.front()->op);
    EXPECT(env, !log.overlapped(line_of(y), from), "round %d (delay %d): two writebacks of Y in flight at once", round,
           delay);
    check_memory_line(env, y, 0, "eviction", round);
    ++round;
  }

  printf("copy_wait_evict: %d fills answered while Y's copy waited, %d rounds with fills held until the copy left\n",
         answered_while_waiting, held_behind_copy);
  EXPECT(env, answered_while_waiting > 0, "no fill into Y's set was answered while its copy waited");
  EXPECT(env, held_behind_copy > 0, "no round held a fill into Y's set until Y's copy had left");
}
