// =============================================================================
// race_abort_store.cpp : aborts swept across a tracked store's buffer write
// =============================================================================
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80800000ull;
constexpr uint64_t kOtherLine = 0x10000ull;  // same set and bank, another line

enum Source { SOURCE_SNOOP, SOURCE_TXABORT, SOURCE_SIBLING };

const char* source_name(int s) {
  if (s == SOURCE_SNOOP) return "SNP_INV of its read line";
  return s == SOURCE_TXABORT ? "TXABORT" : "sibling store to its read line";
}

struct Round {
  int index = 0;
  int offset = 0;
  int source = SOURCE_SNOOP;
  bool dirty = false;
  bool busy_bank = false;
  int reset_after = 0;
  uint64_t x = 0;  // line written by the transaction
  uint64_t y = 0;  // line read by the transaction
  uint8_t mask() const { return busy_bank ? 0x0f : 0xff; }
  uint64_t store_value() const { return 0x5a5a000000000000ull | (uint64_t(index) << 8); }
};

int expected_cause(int source) {
  return source == SOURCE_SNOOP ? CAUSE_CONFLICT_EXT : source == SOURCE_TXABORT ? CAUSE_EXPLICIT : CAUSE_CONFLICT_SIB;
}

void run_round(Env& env, SnoopWrite& writer, const Round& r, Tally& tally) {
  char what[200];

  // X clean exclusive or dirty, Y clean, and the busy bank's line resident
  for (int w = 0; w < 2; ++w) {
    if (r.dirty)
      env.do_store(1, r.x + 8 * uint64_t(w), 0x0d00000000000000ull | (uint64_t(r.index) << 8) | uint64_t(w));
    else
      env.do_load(1, r.x + 8 * uint64_t(w));
  }
  env.do_load(1, r.y);
  if (r.busy_bank) env.do_load(1, r.x + kOtherLine + 8);
  settle(env);
  const uint64_t before = env.serial.committed(r.x + 8);

  env.do_tx(0, OP_TXBEGIN);
  env.do_load(0, r.y);
  if (r.source == SOURCE_SNOOP) writer.arm(r.y, 0x4b4b000000000000ull | uint64_t(r.index));

  // The sibling's loads take X's bank through both ports around the store
  if (r.busy_bank)
    for (int k = 0; k < 24; ++k) env.core.load(1, r.x + kOtherLine + 8, SIZE_8, k & 1);

  OpP store, closer;
  uint64_t abort_at = 0;
  place(
      env, r.offset, [&] { store = env.core.store(0, r.x + 8, r.store_value(), r.mask()); },
      [&] {
        abort_at = env.cycle();
        if (r.source == SOURCE_SNOOP) env.home.send_snoop_to_l1(SNP_INV, line_of(r.y), env.cycle());
        if (r.source == SOURCE_TXABORT) closer = env.core.txop(0, OP_TXABORT, false, uint8_t(r.index));
        if (r.source == SOURCE_SIBLING) env.core.store(1, r.y, 0x7e7e000000000000ull | uint64_t(r.index));
      });
  env.run(1);
  const int measured = store->accepted ? int(long(abort_at) - long(store->accept_cycle)) : r.offset;
  snprintf(what, sizeof what, "round %d (%s %d cycles after the tracked %sstore to a %s line%s%s)", r.index,
           source_name(r.source), measured, r.mask() != 0xff ? "partial " : "", r.dirty ? "dirty" : "clean",
           r.busy_bank ? ", bank busy with loads" : "", r.reset_after ? ", then reset" : "");

  if (r.reset_after) {
    reset_after_meeting(env, r.reset_after, tally, measured, what);
  } else {
    env.run_until([&] { return env.ref.thread(0).doomed || (closer && closer->done); }, 2000, "the abort");
    if (!closer) closer = env.core.txop(0, OP_TXEND);
    env.wait(closer);
    const TxRsp& rsp = closer->tx_rsp;
    const int cause = expected_cause(r.source);
    const bool conflict = r.source != SOURCE_TXABORT;
    tally.add(measured, rsp.status == TX_ABORTED ? "aborted" : "committed");
    EXPECT(env, rsp.status == TX_ABORTED && rsp.depth == 0 && rsp.cause == cause && rsp.conflict_valid == conflict &&
                    rsp.conflict_addr == (conflict ? r.y : 0),
           "%s: %s returned %d depth %d cause %s conflict %d at 0x%llx, %s expected", what, op_name(closer->st.op),
           rsp.status, rsp.depth, cause_name(rsp.cause), int(rsp.conflict_valid),
           (unsigned long long)rsp.conflict_addr, cause_name(cause));
    if (r.source == SOURCE_TXABORT) EXPECT(env, rsp.code == (r.index & 0xff), "%s: code %d", what, rsp.code);
    env.wait_idle();
  }

  // The store was dropped, so the cache and memory keep the word it wrote.
  // A reset loses dirty data, which the serial image follows.
  const uint64_t kept = r.reset_after ? env.serial.committed(r.x + 8) : before;
  OpP look = env.do_load(1, r.x + 8);
  EXPECT(env, look->ld_rsp.status != LD_OK || look->ld_rsp.data == kept,
         "%s: the sibling reads 0x%llx from the written word after the abort, 0x%llx before the transaction", what,
         (unsigned long long)look->ld_rsp.data, (unsigned long long)kept);
  memory_matches(env, r.x, 2, what);
  EXPECT(env, env.home.memory(line_of(r.x)).word[1] == kept,
         "%s: memory holds 0x%llx in the written word, 0x%llx before the transaction", what,
         (unsigned long long)env.home.memory(line_of(r.x)).word[1], (unsigned long long)kept);
  // The snooper's word of Y, not the copy the L1 read
  writer.disarm();
  env.do_load(1, r.y);
  memory_matches(env, r.y, 1, what);
}

Round make(int index, int offset, int source, bool dirty, bool busy) {
  Round r;
  r.index = index;
  r.offset = offset;
  r.source = source;
  r.dirty = dirty;
  r.busy_bank = busy;
  r.x = kBase + 2 * kLineBytes * uint64_t(index % 64) + 0x100000ull * uint64_t(index / 64);
  r.y = r.x + kLineBytes;
  return r;
}

void series(Env& env, const char* test, bool dirty, bool busy) {
  bring_up(env);
  SnoopWrite writer(env);
  Tally tally;
  int index = 0;
  for (int source : {SOURCE_SNOOP, SOURCE_TXABORT, SOURCE_SIBLING}) {
    if (busy && source == SOURCE_SIBLING) continue;
    const int lo = source == SOURCE_TXABORT ? 0 : -kRaceReach;
    for (int offset = lo; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index)
      run_round(env, writer, make(index, offset, source, dirty, busy), tally);
  }
  tally.print(test);
}

}  // namespace

// Thread 0 has read line Y, and its tracked store to line X is accepted from
// 12 cycles before to 12 cycles after an abort: a snoop of Y, a sibling store
// to Y, or its own TXABORT (which follows the store in program order, so
// only later offsets exist). The abort must carry its cause and address, and
// the store must be dropped, whether it waits, sits in the store data buffer
// or is being written to its bank (section 6.2). X is clean or dirty, and in
// the busy_bank series the store is partial and the sibling's loads hold
// X's bank.
STV_TEST(race_abort_store_clean) { series(env, "race_abort_store_clean", false, false); }
STV_TEST(race_abort_store_dirty) { series(env, "race_abort_store_dirty", true, false); }
STV_TEST(race_abort_store_busy_bank) { series(env, "race_abort_store_busy_bank", false, true); }

// The snoop and TXABORT series on a dirty line, with the block reset in the
// cycle after the later event
STV_TEST(race_abort_store_reset) {
  bring_up(env);
  SnoopWrite writer(env);
  Tally tally;
  int index = 0;
  for (int source : {SOURCE_SNOOP, SOURCE_TXABORT}) {
    const int lo = source == SOURCE_TXABORT ? 0 : -kRaceReach;
    for (int offset = lo; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index) {
      Round r = make(index, offset, source, true, false);
      r.reset_after = 1;
      run_round(env, writer, r, tally);
    }
  }
  tally.print("race_abort_store_reset");
}
