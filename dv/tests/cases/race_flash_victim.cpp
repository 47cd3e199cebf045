// =============================================================================
// race_flash_victim.cpp : flashes swept across a W line entering the buffer
// =============================================================================
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x81200000ull;
constexpr int kSetsUsed = 64;

enum End { END_TXABORT, END_SNOOP, END_COMMIT };

struct Round {
  int index = 0;
  int offset = 0;
  int end = END_TXABORT;
  int reset_after = 0;
  uint64_t base = 0;
  uint64_t way(int i) const { return base + kWayStride * uint64_t(i); }
  uint64_t spare() const { return base + kLineBytes; }  // read by the transaction in another set
  uint64_t value(int i) const { return 0x0f1a000000000000ull | (uint64_t(index) << 8) | uint64_t(i); }
};

const char* end_name(int e) { return e == END_TXABORT ? "TXABORT" : e == END_SNOOP ? "SNP_INV abort" : "TXEND"; }

void run_round(Env& env, FillHold& hold, const Round& r, Tally& tally) {
  char what[200];

  // Thread 1 writes every way of the set and reads a line of another set
  env.do_load(0, r.spare());
  settle(env);
  std::vector<uint64_t> before;
  for (int i = 0; i < kWays; ++i) before.push_back(env.serial.committed(r.way(i)));
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(1, r.spare());
  for (int i = 0; i < kWays; ++i) env.do_store(1, r.way(i), r.value(i));
  env.do_tx(1, OP_TXSTAT);
  env.wait_idle();

  // Thread 0's miss of a ninth line moves one of them to the victim buffer
  hold.arm(r.way(kWays));
  OpP miss = env.core.load(0, r.way(kWays));
  if (!hold.wait_held()) return;
  OpP closer;
  uint64_t released = 0, ended = 0;
  place(
      env, r.offset,
      [&] {
        released = env.cycle();
        hold.release();
      },
      [&] {
        ended = env.cycle();
        if (r.end == END_TXABORT) closer = env.core.txop(1, OP_TXABORT, false, uint8_t(r.index));
        if (r.end == END_COMMIT) closer = env.core.txop(1, OP_TXEND);
        if (r.end == END_SNOOP) env.home.send_snoop_to_l1(SNP_INV, line_of(r.spare()), env.cycle());
      });
  env.run(1);
  const int measured = int(long(ended) - long(released));
  snprintf(what, sizeof what, "round %d (%s of the writer %d cycles after the fill that evicts one of its lines%s)",
           r.index, end_name(r.end), measured, r.reset_after ? ", then reset" : "");

  if (r.reset_after) {
    reset_after_meeting(env, r.reset_after, tally, measured, what);
    std::vector<uint64_t> lines;
    for (int i = 0; i <= kWays; ++i) lines.push_back(r.way(i));
    lines.push_back(r.spare());
    for (uint64_t a : lines) env.do_load(1, a);
    memory_matches(env, lines, 2, what);
    return;
  }

  env.wait(miss, 4000);
  if (r.end == END_SNOOP) {
    env.run_until([&] { return env.ref.thread(1).doomed; }, 2000, "the abort");
    closer = env.core.txop(1, OP_TXABORT, false, uint8_t(r.index));
  }
  env.wait(closer);
  const TxRsp& rsp = closer->tx_rsp;
  const bool committed = rsp.status == TX_OK;
  tally.add(measured, committed ? "committed" : "aborted");
  if (r.end == END_COMMIT)
    EXPECT(env, committed, "%s: TXEND returned %d cause %s with no conflict", what, rsp.status, cause_name(rsp.cause));
  else
    EXPECT(env, !committed && rsp.depth == 0 &&
                    rsp.cause == (r.end == END_SNOOP ? CAUSE_CONFLICT_EXT : CAUSE_EXPLICIT),
           "%s: %s returned %d depth %d cause %s", what, op_name(closer->st.op), rsp.status, rsp.depth,
           cause_name(rsp.cause));
  EXPECT(env, miss->ld_rsp.status == LD_OK, "%s: the ninth line's load returned %s", what,
         status_name(miss->ld_rsp.status));
  env.wait_idle();

  // The owner reads every line back, from the L1, the buffer or memory
  for (int i = 0; i < kWays; ++i) {
    OpP look = env.do_load(1, r.way(i));
    const uint64_t want = committed ? r.value(i) : before[size_t(i)];
    EXPECT(env, look->ld_rsp.status != LD_OK || look->ld_rsp.data == want,
           "%s: the owner reads 0x%llx from way line %d, 0x%llx expected", what, (unsigned long long)look->ld_rsp.data,
           i, (unsigned long long)want);
  }

  // A dropped entry must not conflict with the owner's next transaction
  env.do_tx(1, OP_TXBEGIN);
  env.do_store(1, r.spare() + 8, r.value(9));
  env.do_tx(1, OP_TXSTAT);
  for (int i = 0; i < kWays; ++i) env.home.send_snoop_to_l1(SNP_INV, line_of(r.way(i)), env.cycle());
  env.wait_idle();
  OpP next = env.do_tx(1, OP_TXEND);
  EXPECT(env, next->done && next->tx_rsp.status == TX_OK,
         "%s: the owner's next transaction returned %d cause %s at 0x%llx after snoops of the old write set", what,
         next->tx_rsp.status, cause_name(next->tx_rsp.cause), (unsigned long long)next->tx_rsp.conflict_addr);

  std::vector<uint64_t> lines;
  for (int i = 0; i <= kWays; ++i) lines.push_back(r.way(i));
  lines.push_back(r.spare());
  memory_matches(env, lines, 2, what);
}

void series(Env& env, const char* test, int end, int reset_after = 0) {
  bring_up(env);
  env.home.config().beat_swap = 0.0;
  env.home.config().latency_min = 6;
  env.home.config().latency_max = 20;
  FillHold hold(env);
  Tally tally;
  int index = 0;
  for (int offset = -kRaceReach; offset <= 2 * kRaceReach && !Log::get().stopped(); ++offset, ++index) {
    Round r;
    r.index = index;
    r.offset = offset;
    r.end = end;
    r.reset_after = reset_after;
    r.base = kBase + 2 * kLineBytes * uint64_t(index % kSetsUsed) +
             kWayStride * uint64_t(2 * kWays) * uint64_t(index / kSetsUsed);
    run_round(env, hold, r, tally);
  }
  tally.print(test);
}

}  // namespace

// Thread 1 has written every way of a set in a transaction when thread 0's
// fill of a ninth line of the set, which moves one of thread 1's lines to
// the victim buffer, arrives from 12 cycles before to 24 cycles after thread
// 1's TXABORT, an SNP_INV that aborts it, or its TXEND. An entry whose owner
// aborts is dropped and one whose owner commits becomes committed (section
// 8, a flash and a W line entering the victim buffer in one cycle). The
// owner must then read the pre-transaction or committed words, and snoops of
// the old write set must not touch its next transaction.
STV_TEST(race_flash_victim_txabort) { series(env, "race_flash_victim_txabort", END_TXABORT); }
STV_TEST(race_flash_victim_snoop) { series(env, "race_flash_victim_snoop", END_SNOOP); }
STV_TEST(race_flash_victim_commit) { series(env, "race_flash_victim_commit", END_COMMIT); }

// The TXABORT series with the block reset in the cycle after the later event
STV_TEST(race_flash_victim_reset) { series(env, "race_flash_victim_reset", END_TXABORT, 1); }
