// =============================================================================
// copy_wait_snoop.cpp : snoop of a line whose clean copy waits
// =============================================================================
#include <string>
#include <vector>

#include "copy_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80340000ull;
constexpr int kHeld = 600;
// Requester of the home node's directed snoops, which then owns the line
constexpr int kRemote = 15;
constexpr int kDelays[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 16, 24, 40, 100, 300};

const char* snoop_name(int op) { return op == SNP_INV ? "SNP_INV" : "SNP_SHARED"; }

}  // namespace

// Thread 0 keeps the copy engine busy with a second clean copy of X, which
// waits for the RSP_COMP of the first one. Thread 1's tracked store to dirty
// Y then needs its own copy, and a snoop of Y arrives a swept number of
// cycles after that store is accepted. After an SNP_INV another agent writes
// Y. Thread 1 aborts, so memory must end with the other agent's data, and no
// WB_KEEP_EXCL of Y may leave after the snoop answer.
STV_TEST(copy_wait_snoop) {
  bring_up(env);
  PortWatch watch(env);
  const int latency_min = env.home.config().latency_min;
  const int latency_max = env.home.config().latency_max;
  int round = 0;
  int waited = 0;

  for (int op : {SNP_INV, SNP_SHARED}) {
    for (int delay : kDelays) {
      if (Log::get().stopped()) break;
      const CopyWait setup = wait_for_copy(env, watch, kBase, round, kHeld, delay);
      const uint64_t y = setup.y;
      const uint64_t tag = setup.tag;

      // Snoop of Y
      const uint64_t asked = env.cycle();
      const PortWatch::Snoop& s = watch.snoop(line_of(y));
      env.home.send_snoop_to_l1(op, line_of(y), asked);
      env.run_until([&] { return s.sent >= asked && s.answered != 0; }, 2000, "the snoop answer");
      env.run_until([&] { return s.beats == 2 || s.answer != SRSP_ACK_DATA; }, 400, "the snoop data");
      const uint64_t answered = s.answered;
      const uint64_t second_copy = watch.first(REQ_WB_KEEP_EXCL, line_of(setup.x), setup.second_from);
      waited += second_copy == 0 || second_copy > answered;

      // Y was dirty and every transaction that had it is aborted first. A
      // copy of Y that left before the snoop gave memory the committed data,
      // and the abort then invalidated Y, which answers without data. The
      // snoop input is registered, and a writeback REQ passes the holding
      // register of stv_fab, so a copy whose REQ leaves up to the cycle after
      // the snoop arrives was taken first.
      const uint64_t y_copy = watch.first(REQ_WB_KEEP_EXCL, line_of(y), setup.from);
      const bool copied_first = y_copy != 0 && y_copy <= asked + 1;
      for (int w = 0; w < 2; ++w) {
        const uint64_t want = 0x2200000000000000ull | tag | uint64_t(w);
        EXPECT(env, (copied_first && s.answer == SRSP_ACK) || (s.answer == SRSP_ACK_DATA && s.data.word[w] == want),
               "round %d (%s, delay %d): answer %d with word %d = 0x%llx, ACK_DATA with 0x%llx expected", round,
               snoop_name(op), delay, s.answer, w, (unsigned long long)s.data.word[w], (unsigned long long)want);
      }

      // Another agent writes Y once it owns it
      if (op == SNP_INV) {
        LineData line = env.home.memory(line_of(y));
        std::vector<WordRef> writes;
        for (int w = 0; w < 2; ++w) {
          line.word[w] = 0x6600000000000000ull | tag | uint64_t(w);
          writes.push_back({y + 8 * uint64_t(w), 0xff, line.word[w]});
        }
        const bool taken = env.run_until(
            [&] {
              env.home.agent_writeback(kRemote, REQ_WB_FULL, line_of(y), line, env.cycle());
              return env.home.memory(line_of(y)).word[0] == line.word[0];
            },
            200, "the remote write of Y");
        std::string why;
        if (taken) {
          EXPECT(env, env.serial.commit(kRemote, env.cycle(), {}, writes, why), "round %d: remote write of Y: %s",
                 round, why.c_str());
        }
      }
      env.home.config().latency_min = latency_min;
      env.home.config().latency_max = latency_max;

      // Thread 0 commits once X is copied, thread 1 aborts
      OpP end0 = env.do_tx(0, OP_TXEND);
      OpP end1 = env.do_tx(1, OP_TXABORT);
      EXPECT(env, end0->done && end1->done, "round %d: a TXEND or TXABORT was not answered", round);
      env.wait_idle(10000);

      // After the snoop Y is clean or carries W, so it is never copied again
      const uint64_t late_copy = watch.first(REQ_WB_KEEP_EXCL, line_of(y), answered);
      EXPECT(env, late_copy == 0,
             "round %d (%s, delay %d): WB_KEEP_EXCL of Y in cycle %llu, after the snoop answer in cycle %llu", round,
             snoop_name(op), delay, (unsigned long long)late_copy, (unsigned long long)answered);

      check_memory(env, setup, false, snoop_name(op), round, delay);
      ++round;
    }
  }
  printf("copy_wait_snoop: the snoop was answered while X's second copy waited in %d of %d rounds\n", waited, round);
  EXPECT(env, waited > 0, "no round answered the snoop while the copy engine was busy");
}
