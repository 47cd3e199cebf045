// =============================================================================
// copy_pending.cpp : stores that wait for the clean copy of their line
// =============================================================================
#include <string>
#include <vector>

#include "copy_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80360000ull;
constexpr int kHeld = 400;
constexpr int kRemote = 15;

// Words of Y that thread 1 stores to while Y waits for its copy
uint64_t spec_value(uint64_t tag, int word) { return 0x5500000000000000ull | tag | uint64_t(0x10 * word); }

// The committed image of Y, which memory must hold after an SNP_INV
void check_line(Env& env, uint64_t line_addr, const char* what, int round) {
  for (int w = 0; w < 8; ++w) {
    const uint64_t want = env.serial.committed(line_addr + 8 * uint64_t(w));
    const uint64_t got = env.home.memory(line_of(line_addr)).word[w];
    EXPECT(env, got == want, "%s round %d: memory word %d of line 0x%llx holds 0x%llx, 0x%llx expected", what, round,
           w, (unsigned long long)line_addr, (unsigned long long)got, (unsigned long long)want);
  }
}

// Thread 0 closes its transaction on X and both threads end idle
void finish(Env& env) {
  OpP end0 = env.do_tx(0, OP_TXEND);
  EXPECT(env, end0->done, "thread 0 TXEND was not answered");
  env.wait_idle(10000);
}

}  // namespace

// Y waits for its copy behind the copy engine, which holds X's second copy
// until the first one's RSP_COMP. Thread 1 stores two more words of Y, in the
// next cycle and two cycles later, and aborts while Y still waits. No copy of
// Y may leave, the line must stay dirty with its committed data, and an
// SNP_INV must then carry that data to memory.
STV_TEST(copy_pending_abort) {
  bring_up(env);
  PortWatch watch(env);
  int round = 0;
  for (int delay : {0, 1, 3, 10, 60}) {
    if (Log::get().stopped()) break;
    const CopyWait setup = wait_for_copy(env, watch, kBase, round, kHeld, 0);
    const uint64_t y = setup.y;
    env.core.store(1, y + 8, spec_value(setup.tag, 1));
    env.run(2);
    env.core.store(1, y + 16, spec_value(setup.tag, 2));
    env.run(uint64_t(delay));
    OpP abort = env.do_tx(1, OP_TXABORT, false, uint8_t(round));
    EXPECT(env, abort->tx_rsp.status == TX_ABORTED, "round %d: TXABORT answered %d", round, abort->tx_rsp.status);
    const uint64_t aborted = env.cycle();

    // The waiting entries are gone and the line still holds committed data
    for (int t = 0; t < 2; ++t)
      for (int w = 0; w < 3; ++w) env.do_load(t, y + 8 * uint64_t(w));
    finish(env);
    EXPECT(env, watch.first(REQ_WB_KEEP_EXCL, line_of(y), setup.from) == 0,
           "round %d (delay %d): Y was copied although its store aborted before the copy was taken", round, delay);

    // Y stayed dirty, so the snoop carries the committed words
    const PortWatch::Snoop& s = watch.snoop(line_of(y));
    env.home.send_snoop_to_l1(SNP_INV, line_of(y), env.cycle());
    env.run_until([&] { return s.answered > aborted && (s.beats == 2 || s.answer != SRSP_ACK_DATA); }, 2000,
                  "the snoop of Y");
    EXPECT(env, s.answer == SRSP_ACK_DATA, "round %d: the snoop of Y was answered %d, ACK_DATA expected", round,
           s.answer);
    env.wait_idle(10000);
    check_line(env, y, "copy_pending_abort", round);
    ++round;
  }
}

// As above, but thread 1 commits. Its copy must carry only the committed
// words, exactly one copy may leave, and after the commit the line must still
// be dirty, so an SNP_INV carries the new words to memory.
STV_TEST(copy_pending_commit) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  int round = 0;
  for (int gap : {0, 1, 2, 5}) {
    if (Log::get().stopped()) break;
    const CopyWait setup = wait_for_copy(env, watch, kBase + 0x4000, round, kHeld, 0);
    const uint64_t y = setup.y;
    const uint64_t before1 = env.serial.committed(y + 8);
    env.core.store(1, y + 8, spec_value(setup.tag, 1));
    env.run(uint64_t(gap));
    env.core.store(1, y + 16, spec_value(setup.tag, 2));
    OpP end1 = env.do_tx(1, OP_TXEND);
    EXPECT(env, end1->tx_rsp.status == TX_OK, "round %d: thread 1 TXEND answered %d", round, end1->tx_rsp.status);
    finish(env);

    const std::vector<const WritebackLog::Entry*> copies = log.of(line_of(y), setup.from);
    int keep = 0;
    for (const WritebackLog::Entry* e : copies) {
      if (e->op != REQ_WB_KEEP_EXCL) continue;
      ++keep;
      EXPECT(env, e->data.word[1] == before1,
             "round %d (gap %d): the copy of Y carries word 1 = 0x%llx, the committed 0x%llx expected", round, gap,
             (unsigned long long)e->data.word[1], (unsigned long long)before1);
    }
    EXPECT(env, keep == 1, "round %d (gap %d): %d WB_KEEP_EXCL of Y, one expected", round, gap, keep);

    const PortWatch::Snoop& s = watch.snoop(line_of(y));
    const uint64_t asked = env.cycle();
    env.home.send_snoop_to_l1(SNP_INV, line_of(y), asked);
    env.run_until([&] { return s.answered > asked && (s.beats == 2 || s.answer != SRSP_ACK_DATA); }, 2000,
                  "the snoop of Y");
    EXPECT(env, s.answer == SRSP_ACK_DATA,
           "round %d: the snoop of Y after the commit was answered %d, ACK_DATA expected (the copy left it clean)",
           round, s.answer);
    env.wait_idle(10000);
    check_line(env, y, "copy_pending_commit", round);
    ++round;
  }
}

// A partial store of thread 1 made before TXBEGIN is still in the store data
// buffer when the tracked partial store to the same word arrives and waits for
// Y's copy. The two must stay apart: after an abort the word holds the first
// store's bytes only, and after a commit both.
STV_TEST(copy_pending_merge_older) {
  bring_up(env);
  PortWatch watch(env);
  int round = 0;
  for (bool commit : {false, true}) {
    for (int gap : {0, 2}) {
      if (Log::get().stopped()) break;
      const uint64_t x = kBase + 0x8000 + kLineBytes * uint64_t(2 * round);
      const uint64_t y = x + kLineBytes;
      const uint64_t tag = uint64_t(round) << 8;
      for (int w = 0; w < 2; ++w) {
        env.do_store(0, x + 8 * uint64_t(w), 0x1100000000000000ull | tag | uint64_t(w));
        env.do_store(1, y + 8 * uint64_t(w), 0x2200000000000000ull | tag | uint64_t(w));
      }
      env.do_tx(0, OP_TXSTAT);
      env.do_tx(1, OP_TXSTAT);
      env.wait_idle();

      // The copy engine is kept busy with X while Y waits
      const int latency_min = env.home.config().latency_min;
      const int latency_max = env.home.config().latency_max;
      env.home.config().latency_min = kHeld;
      env.home.config().latency_max = kHeld;
      env.do_tx(0, OP_TXBEGIN);
      env.core.store(0, x, 0x3300000000000000ull | tag);
      env.run_until([&] { return watch.first(REQ_WB_KEEP_EXCL, line_of(x), 0) != 0; }, 400, "the first copy of X");
      env.run(4);
      env.do_tx(0, OP_TXEND);
      env.do_tx(0, OP_TXBEGIN);
      env.core.store(0, x + 8, 0x4400000000000000ull | tag);
      env.run(20);

      // Untracked low half, then the tracked high half of word 1 of Y
      env.core.store(1, y + 8, 0x0000000077777777ull, 0x0f);
      env.core.txop(1, OP_TXBEGIN);
      env.run(uint64_t(gap));
      env.core.store(1, y + 8, 0x6666666600000000ull, 0xf0);
      env.home.config().latency_min = latency_min;
      env.home.config().latency_max = latency_max;
      OpP end1 = commit ? env.do_tx(1, OP_TXEND) : env.do_tx(1, OP_TXABORT, false, 7);
      EXPECT(env, end1->tx_rsp.status == (commit ? TX_OK : TX_ABORTED), "round %d: thread 1 ended with %d", round,
             end1->tx_rsp.status);
      for (int t = 0; t < 2; ++t) env.do_load(t, y + 8);
      finish(env);
      const uint64_t asked = env.cycle();
      const PortWatch::Snoop& s = watch.snoop(line_of(y));
      env.home.send_snoop_to_l1(SNP_INV, line_of(y), asked);
      env.run_until([&] { return s.answered > asked && (s.beats == 2 || s.answer != SRSP_ACK_DATA); }, 2000,
                    "the snoop of Y");
      env.wait_idle(10000);
      check_line(env, y, commit ? "copy_pending_merge_older commit" : "copy_pending_merge_older abort", round);
      ++round;
    }
  }
}

// While Y waits for its copy, a tracked load of thread 0 to Y sees thread 1's
// W and aborts it, and the load then returns the committed word. The load is
// offered once the store has been performed, 4 or more cycles after it was
// accepted.
STV_TEST(copy_pending_sibling_load) {
  bring_up(env);
  PortWatch watch(env);
  int round = 0;
  for (int delay : {4, 8, 40}) {
    if (Log::get().stopped()) break;
    const CopyWait setup = wait_for_copy(env, watch, kBase + 0xc000, round, kHeld, delay);
    OpP load = env.do_load(0, setup.y);
    EXPECT(env, load->ld_rsp.status == LD_OK, "round %d: thread 0 load of Y ended %s", round,
           status_name(load->ld_rsp.status));
    OpP stat = env.do_tx(1, OP_TXSTAT);
    EXPECT(env, stat->tx_rsp.cause == CAUSE_CONFLICT_SIB, "round %d: thread 1 cause %s, CONFLICT_SIB expected", round,
           cause_name(stat->tx_rsp.cause));
    env.do_tx(1, OP_TXABORT);
    finish(env);
    ++round;
  }
}

// Thread 1 fills the store data buffer with copy-waiting entries, one for
// every word of Y, and thread 0 then stores to another line. Thread 0's store
// is performed only after Y's copy has released its entries, the copy itself
// never waits for them, and both transactions commit with every word.
STV_TEST(copy_pending_full_buffer) {
  bring_up(env);
  PortWatch watch(env);
  const CopyWait setup = wait_for_copy(env, watch, kBase + 0x10000, 0, kHeld, 0);
  const uint64_t y = setup.y;
  for (int w = 1; w < 8; ++w) env.core.store(1, y + 8 * uint64_t(w), spec_value(setup.tag, w));
  env.run(10);
  const uint64_t other = setup.x + 0x400;
  OpP late = env.core.store(0, other, 0x7700000000000000ull | setup.tag);
  OpP stat = env.core.txop(0, OP_TXSTAT);
  env.run(100);
  EXPECT(env, !stat->done, "thread 0's TXSTAT was answered while the buffer was full of entries waiting for Y's copy");
  OpP end1 = env.do_tx(1, OP_TXEND);
  EXPECT(env, end1->tx_rsp.status == TX_OK, "thread 1 TXEND answered %d", end1->tx_rsp.status);
  env.wait(stat, 4000);
  EXPECT(env, stat->done && late->accepted, "thread 0's store behind the full buffer was not performed");
  finish(env);
  const PortWatch::Snoop& s = watch.snoop(line_of(y));
  const uint64_t asked = env.cycle();
  env.home.send_snoop_to_l1(SNP_INV, line_of(y), asked);
  env.run_until([&] { return s.answered > asked && (s.beats == 2 || s.answer != SRSP_ACK_DATA); }, 2000,
                "the snoop of Y");
  env.wait_idle(10000);
  check_line(env, y, "copy_pending_full_buffer", 0);
}

// Reset while Y is copy-pending: the copy-waiting entries and the request are
// gone, no copy of Y leaves afterwards, and both threads are idle.
STV_TEST(copy_pending_reset) {
  bring_up(env);
  PortWatch watch(env);
  const CopyWait setup = wait_for_copy(env, watch, kBase + 0x14000, 0, kHeld, 2);
  env.core.store(1, setup.y + 8, spec_value(setup.tag, 1));
  env.run(3);
  env.hold_reset(true);
  env.run(4);
  env.hold_reset(false);
  env.run(2);
  const uint64_t after = env.cycle();
  for (int t = 0; t < 2; ++t) {
    OpP s = env.do_tx(t, OP_TXSTAT);
    EXPECT(env, s->tx_rsp.depth == 0 && s->tx_rsp.status == TX_OK, "thread %d after reset: depth %d status %d", t,
           s->tx_rsp.depth, s->tx_rsp.status);
  }
  for (int w = 0; w < 2; ++w) env.do_load(1, setup.y + 8 * uint64_t(w));
  env.wait_idle(10000);
  EXPECT(env, watch.first(REQ_WB_KEEP_EXCL, line_of(setup.y), after) == 0, "a copy of Y left after the reset");
}
