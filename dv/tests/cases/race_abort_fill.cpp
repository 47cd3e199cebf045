// =============================================================================
// race_abort_fill.cpp : aborts swept across the fill of a tracked miss
// =============================================================================
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x81000000ull;

struct Round {
  int index = 0;
  int offset = 0;
  bool store = false;    // the tracked miss is a store
  bool sibling = false;  // the abort is a sibling store to Y, else an SNP_INV of Y
  int reset_after = 0;
  uint64_t x = 0;  // line missed by the transaction
  uint64_t y = 0;  // line read by the transaction
  uint64_t z = 0;  // line of the next transaction
};

Round make(int index, int offset, bool store, bool sibling) {
  Round r;
  r.index = index;
  r.offset = offset;
  r.store = store;
  r.sibling = sibling;
  r.x = kBase + 4 * kLineBytes * uint64_t(index % 32) + 0x40000ull * uint64_t(index / 32);
  r.y = r.x + kLineBytes;
  r.z = r.x + 2 * kLineBytes;
  return r;
}

void run_round(Env& env, FillHold& hold, const Round& r, Tally& tally) {
  char what[200];
  env.do_load(1, r.y);
  env.do_load(1, r.z);
  settle(env);

  // The tracked miss of X waits for its fill at the home node
  env.do_tx(0, OP_TXBEGIN);
  env.do_load(0, r.y);
  hold.arm(r.x);
  OpP miss = r.store ? env.core.store(0, r.x + 8, 0x6f6f000000000000ull | uint64_t(r.index)) : env.core.load(0, r.x);
  if (!hold.wait_held()) return;

  uint64_t released = 0, aborted = 0;
  place(
      env, r.offset,
      [&] {
        released = env.cycle();
        hold.release();
      },
      [&] {
        aborted = env.cycle();
        if (r.sibling)
          env.core.store(1, r.y, 0x1b1b000000000000ull | uint64_t(r.index));
        else
          env.home.send_snoop_to_l1(SNP_INV, line_of(r.y), env.cycle());
      });
  env.run(1);
  const int measured = int(long(aborted) - long(released));
  snprintf(what, sizeof what, "round %d (%s %d cycles after the fill of a tracked %s miss%s)", r.index,
           r.sibling ? "sibling store to the read line" : "SNP_INV of the read line", measured,
           r.store ? "store" : "load", r.reset_after ? ", then reset" : "");

  if (r.reset_after) {
    reset_after_meeting(env, r.reset_after, tally, measured, what);
  } else {
    env.wait(miss, 4000);
    env.run_until([&] { return env.ref.thread(0).doomed; }, 2000, "the abort");
    OpP closer = env.do_tx(0, OP_TXABORT, false, uint8_t(r.index));
    const TxRsp& rsp = closer->tx_rsp;
    const int cause = r.sibling ? CAUSE_CONFLICT_SIB : CAUSE_CONFLICT_EXT;
    EXPECT(env, rsp.status == TX_ABORTED && rsp.depth == 0 && rsp.cause == cause && rsp.conflict_valid &&
                    rsp.conflict_addr == r.y,
           "%s: TXABORT returned %d depth %d cause %s conflict %d at 0x%llx, %s at 0x%llx expected", what, rsp.status,
           rsp.depth, cause_name(rsp.cause), int(rsp.conflict_valid), (unsigned long long)rsp.conflict_addr,
           cause_name(cause), (unsigned long long)r.y);
    tally.add(measured, r.store ? "store dropped" : std::string("load ") + status_name(miss->ld_rsp.status));
    env.wait_idle();

    // The fill set no R or W for the aborted transaction, so a snoop of X
    // must not touch the next one, which reads and writes only Z
    env.do_tx(0, OP_TXBEGIN);
    env.do_load(0, r.z);
    env.do_store(0, r.z + 8, 0x2d2d000000000000ull | uint64_t(r.index));
    env.do_tx(0, OP_TXSTAT);
    env.home.send_snoop_to_l1(SNP_INV, line_of(r.x), env.cycle());
    env.wait_idle();
    OpP end = env.do_tx(0, OP_TXEND);
    EXPECT(env, end->done && end->tx_rsp.status == TX_OK,
           "%s: the next transaction, which touches neither X nor Y, returned %d cause %s at 0x%llx after an "
           "SNP_INV of X", what, end->tx_rsp.status, cause_name(end->tx_rsp.cause),
           (unsigned long long)end->tx_rsp.conflict_addr);
  }
  env.do_load(1, r.x + 8);
  memory_matches(env, std::vector<uint64_t>{r.x, r.y, r.z}, 2, what);
}

void series(Env& env, const char* test, bool store, bool sibling, int reset_after) {
  bring_up(env);
  env.home.config().beat_swap = 0.0;
  FillHold hold(env);
  Tally tally;
  int index = 0;
  for (int offset = -kRaceReach; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index) {
    Round r = make(index, offset, store, sibling);
    r.reset_after = reset_after;
    run_round(env, hold, r, tally);
  }
  tally.print(test);
}

}  // namespace

// Thread 0 has read line Y and missed line X with a tracked load or store
// when an SNP_INV of Y, or a sibling store to Y, aborts it from 12 cycles
// before to 12 cycles after X's fill arrives. The abort wins over the fill,
// which is installed without R or W (section 8, an abort and a tracked fill
// of the thread in one cycle). A tracked load returns the fill's data only
// ahead of the abort note, a tracked store is dropped, and a later SNP_INV
// of X must not abort thread 0's next transaction, which touches only a
// third line.
STV_TEST(race_abort_fill_load) { series(env, "race_abort_fill_load", false, false, 0); }
STV_TEST(race_abort_fill_store) { series(env, "race_abort_fill_store", true, false, 0); }
STV_TEST(race_abort_fill_sibling) { series(env, "race_abort_fill_sibling", false, true, 0); }

// The snoop series of tracked stores with the block reset in the cycle after
// the later event
STV_TEST(race_abort_fill_reset) { series(env, "race_abort_fill_reset", true, false, 1); }
