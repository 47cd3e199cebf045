// =============================================================================
// copy_wait_flush.cpp : eviction, abort or flush of a waiting copy line
// =============================================================================
#include <map>
#include <vector>

#include "copy_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80380000ull;
constexpr int kHeld = 600;
constexpr int kDelays[] = {0, 1, 2, 3, 4, 5, 6, 8, 10, 12, 16, 24, 40, 100, 300};

enum Event { kEvict, kAbort, kParity };

const char* event_name(int event) {
  return event == kEvict ? "eviction" : event == kAbort ? "abort" : "state parity";
}

int writebacks(const PortWatch& watch, uint64_t line, uint64_t from) {
  return watch.count(REQ_WB_FULL, line, from) + watch.count(REQ_WB_KEEP_EXCL, line, from) +
         watch.count(REQ_WB_KEEP_SHARED, line, from);
}

}  // namespace

// Thread 0 holds the copy engine with a second copy of X, as in
// copy_wait_snoop. While the copy of dirty Y for thread 1's tracked store
// waits, sixteen fills into Y's set try to push Y out, thread 1 aborts, or
// a state word upset on Y is found by the abort flash of thread 0, which
// aborts thread 1 with TXS_PARITY and flushes Y poisoned. Y must leave once
// in each round, never as WB_KEEP_EXCL after the flush began or after an
// abort of thread 1, and memory must end with the committed image.
STV_TEST(copy_wait_flush) {
  bring_up(env);
  PortWatch watch(env);
  const int latency_min = env.home.config().latency_min;
  const int latency_max = env.home.config().latency_max;
  int round = 0;
  int evicted_first = 0;

  // Writebacks of the round's Y in flight, to catch a second one sent before
  // the first one's RSP_COMP
  uint64_t watched = ~uint64_t(0);
  std::map<int, uint64_t> in_flight;
  std::vector<uint64_t> overlaps;
  watch.each_cycle = [&](uint64_t cycle) {
    const DutInputs& in = env.in_;
    const DutOutputs& out = env.out_;
    if (in.rsp_valid && in.rsp.op == RSP_COMP) in_flight.erase(in.rsp.id);
    if (out.req_valid && !out.req.resend && out.req.line == watched && out.req.op >= REQ_WB_FULL &&
        out.req.op <= REQ_WB_KEEP_SHARED) {
      if (!in_flight.empty()) overlaps.push_back(cycle);
      in_flight[out.req.id] = cycle;
    }
  };

  int copied_late[3] = {0, 0, 0};
  int cancelled = 0;
  int engine_busy = 0;
  for (int event : {kEvict, kAbort, kParity}) {
    for (int delay : kDelays) {
      if (Log::get().stopped()) break;
      watched = line_of(kBase + kLineBytes * uint64_t(2 * round + 1));
      in_flight.clear();
      overlaps.clear();
      const CopyWait setup = wait_for_copy(env, watch, kBase, round, kHeld, delay);
      const uint64_t x = setup.x;
      const uint64_t y = setup.y;
      const uint64_t tag = setup.tag;
      const uint64_t from = setup.from;
      const uint64_t second_from = setup.second_from;
      const uint64_t event_at = env.cycle();
      uint64_t event_end = 0;
      uint64_t flash_from = event_at;
      if (event == kEvict) {
        // Twice the ways, so that Y goes unless the victim choice passes over it
        std::vector<OpP> fills;
        for (int k = 1; k <= 2 * kWays; ++k) fills.push_back(env.core.load(1, y + uint64_t(k) * kWayStride));
        env.run_until([&] { return all_done(fills); }, 4000, "the fills into Y's set");
        event_end = env.cycle();
      } else if (event == kParity) {
        // Thread 0 reads Y to write its state word, then its abort flash
        // clears R0 there and finds the upset
        env.ref.provoked.parity = true;
        env.ref.provoked.poison = true;
        if (!arm(env, reg::kInjState, 1, 8, 8)) return;
        OpP load = env.core.load(0, y);
        env.run_until([&] { return load->done; }, 4000, "the tracked load of Y");
        if (!injected(env)) return;
        flash_from = env.cycle();
        OpP abort = env.do_tx(0, OP_TXABORT);
        event_end = env.cycle();
        EXPECT(env, env.ref.thread(1).doomed,
               "round %d (state parity, delay %d): thread 1 was not aborted by the flash that found Y's upset",
               round, delay);
        EXPECT(env, abort->tx_rsp.status == TX_ABORTED, "round %d (state parity, delay %d): TXABORT returned %d",
               round, delay, abort->tx_rsp.status);
      } else {
        OpP abort = env.do_tx(1, OP_TXABORT);
        event_end = env.cycle();
        EXPECT(env, abort->tx_rsp.status == TX_ABORTED, "round %d (abort, delay %d): TXABORT returned %d", round,
               delay, abort->tx_rsp.status);
      }
      env.home.config().latency_min = latency_min;
      env.home.config().latency_max = latency_max;

      // Thread 0 commits once X is copied, then Y's writeback settles
      if (event != kParity) {
        OpP end0 = env.do_tx(0, OP_TXEND);
        EXPECT(env, end0->done && end0->tx_rsp.status == TX_OK,
               "round %d (%s, delay %d): TXEND of thread 0 gave %d", round, event_name(event), delay,
               end0->tx_rsp.status);
      }
      env.run(event == kParity ? 1000 : 400);
      const uint64_t spilled = watch.first(REQ_WB_FULL, line_of(y), from);
      const uint64_t copied = watch.first(REQ_WB_KEEP_EXCL, line_of(y), from);
      const uint64_t x_copied = watch.first(REQ_WB_KEEP_EXCL, line_of(x), second_from);
      evicted_first += spilled != 0 && (copied == 0 || spilled < copied);
      copied_late[event] += copied > event_at;
      cancelled += event == kAbort && copied == 0;
      engine_busy += event == kParity && x_copied > event_at;
      printf("copy_wait_flush: round %2d %-12s delay %3d: event %llu to %llu, Y copied %llu, Y written back %llu\n",
             round, event_name(event), delay, (unsigned long long)event_at, (unsigned long long)event_end,
             (unsigned long long)copied, (unsigned long long)spilled);

      // Y leaves at most once before thread 1 ends, and only with committed data
      // A copy made before the upset is a writeback of its own, so parity
      // rounds count from the TXABORT whose flash finds the upset
      const int sent = writebacks(watch, line_of(y), event == kParity ? flash_from : from);
      EXPECT(env, event == kAbort ? sent <= 1 : sent == 1,
             "round %d (%s, delay %d): %d writebacks of Y before thread 1 ended (WB_FULL in cycle %llu, "
             "WB_KEEP_EXCL in cycle %llu)",
             round, event_name(event), delay, sent, (unsigned long long)spilled, (unsigned long long)copied);
      EXPECT(env, spilled == 0 || copied == 0 || copied < spilled,
             "round %d (%s, delay %d): WB_KEEP_EXCL of Y in cycle %llu, after its eviction in cycle %llu", round,
             event_name(event), delay, (unsigned long long)copied, (unsigned long long)spilled);
      EXPECT(env, overlaps.empty(),
             "round %d (%s, delay %d): a writeback of Y was sent in cycle %llu while an earlier one still waited "
             "for RSP_COMP",
             round, event_name(event), delay, (unsigned long long)(overlaps.empty() ? 0 : overlaps[0]));
      if (event == kParity) {
        EXPECT(env, copied == 0 || copied < flash_from,
               "round %d (state parity, delay %d): WB_KEEP_EXCL of Y in cycle %llu, after the flash that marked it "
               "in error ended in cycle %llu",
               round, delay, (unsigned long long)copied, (unsigned long long)event_end);
        EXPECT(env, spilled != 0 && env.home.memory(line_of(y)).poison == 0xff,
               "round %d (state parity, delay %d): Y left as WB_FULL in cycle %llu with poison mask 0x%02x, a "
               "poisoned WB_FULL expected",
               round, delay, (unsigned long long)spilled, env.home.memory(line_of(y)).poison);
      } else if (sent > 0) {
        for (int w = 0; w < 2; ++w) {
          const uint64_t want = env.serial.committed(y + 8 * uint64_t(w));
          const uint64_t got = env.home.memory(line_of(y)).word[w];
          EXPECT(env, got == want,
                 "round %d (%s, delay %d): before thread 1 ended, memory word %d of Y holds 0x%llx, 0x%llx expected",
                 round, event_name(event), delay, w, (unsigned long long)got, (unsigned long long)want);
        }
      }

      // Thread 1 commits after an eviction, which aborts nothing
      if (event == kEvict) {
        OpP end1 = env.do_tx(1, OP_TXEND);
        EXPECT(env, end1->done && end1->tx_rsp.status == TX_OK, "round %d (eviction, delay %d): TXEND of thread 1 gave %d",
               round, delay, end1->tx_rsp.status);
      } else if (event == kParity) {
        OpP end1 = env.do_tx(1, OP_TXEND);
        EXPECT(env, end1->done && end1->tx_rsp.status == TX_ABORTED,
               "round %d (state parity, delay %d): TXEND of thread 1 gave %d with cause %s", round, delay,
               end1->tx_rsp.status, cause_name(end1->tx_rsp.cause));
        printf("copy_wait_flush: round %d (state parity, delay %d): thread 1 aborted with %s\n", round, delay,
               cause_name(end1->tx_rsp.cause));
      } else {
        env.do_store(1, y + 8, 0x7700000000000000ull | tag);
      }
      env.wait_idle(10000);

      check_memory(env, setup, event == kParity, event_name(event), round, delay);
      ++round;
    }
  }
  // The victim choice may pass over Y while its copy waits, so an eviction
  // ahead of the copy is counted and not demanded
  printf("copy_wait_flush: Y was written back by an eviction ahead of its copy in %d rounds\n", evicted_first);
  // A parity round leaves no late copy of Y to count, so the copy is known
  // to have waited when X's second copy still held the engine at the upset
  printf("copy_wait_flush: X's second copy held the copy engine at the upset in %d state parity rounds\n",
         engine_busy);
  // An abort cancels the copy request that waits, and Y then keeps its
  // committed data without a copy
  EXPECT(env, copied_late[kEvict] > 0, "no eviction round started while the copy of Y waited");
  EXPECT(env, copied_late[kAbort] == 0, "a copy of Y left after an abort in %d rounds", copied_late[kAbort]);
  EXPECT(env, cancelled > 0, "no abort round cancelled the copy of Y while it waited");
  EXPECT(env, engine_busy > 0, "no state parity round started while the copy of Y waited");
}
