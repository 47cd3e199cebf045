// =============================================================================
// race_upgrade_snoop.cpp : invalidating snoops swept across an UPGRADE
// =============================================================================
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80a00000ull;

enum Kind { KIND_PLAIN, KIND_TRACKED, KIND_TRACKED_READ };

const char* kind_name(int k) {
  return k == KIND_PLAIN ? "plain store" : k == KIND_TRACKED ? "tracked store" : "tracked store to a read line";
}

struct Round {
  int index = 0;
  int offset = 0;
  int kind = KIND_PLAIN;
  int snoop = SNP_INV;
  int reset_after = 0;
  uint64_t x = 0;
  uint8_t mask() const { return 0xf0; }
  uint64_t value() const { return 0x3c3c3c3c00000000ull | (uint64_t(index) << 40); }
};

void run_round(Env& env, PortWatch& watch, SnoopWrite& writer, const Round& r, Tally& tally) {
  char what[200];

  // X shared: the home node grants GRANT_S to every read in this test
  for (int w = 0; w < 3; ++w) env.do_load(1, r.x + 8 * uint64_t(w));
  settle(env);
  const uint64_t old_word = env.serial.committed(r.x + 8);
  const uint64_t from = env.cycle();

  if (r.kind != KIND_PLAIN) env.do_tx(0, OP_TXBEGIN);
  if (r.kind == KIND_TRACKED_READ) env.do_load(0, r.x + 16);
  writer.arm(r.x + 8, 0x9e9e9e9e9e9e0000ull | uint64_t(r.index));

  OpP store;
  uint64_t snooped = 0;
  place(
      env, r.offset, [&] { store = env.core.store(0, r.x + 8, r.value(), r.mask()); },
      [&] {
        snooped = env.cycle();
        env.home.send_snoop_to_l1(r.snoop, line_of(r.x), env.cycle());
      });
  env.run(1);
  const int measured = store->accepted ? int(long(snooped) - long(store->accept_cycle)) : r.offset;
  snprintf(what, sizeof what, "round %d (%s %d cycles after the %s to a shared line%s)", r.index,
           r.snoop == SNP_INV ? "SNP_INV" : "SNP_SHARED", measured, kind_name(r.kind),
           r.reset_after ? ", then reset" : "");

  if (r.reset_after) {
    reset_after_meeting(env, r.reset_after, tally, measured, what);
  } else {
    env.wait(store, 4000);
    env.do_tx(0, OP_TXSTAT);
    env.wait_idle(20000);
    const int upgrades = watch.count(REQ_UPGRADE, line_of(r.x), from);
    const int uniques = watch.count(REQ_RD_UNIQUE, line_of(r.x), from);
    bool committed = true;
    if (r.kind != KIND_PLAIN) {
      OpP end = env.do_tx(0, OP_TXEND);
      const TxRsp& rsp = end->tx_rsp;
      committed = rsp.status == TX_OK;
      if (!committed)
        EXPECT(env, rsp.depth == 0 && rsp.cause == CAUSE_CONFLICT_EXT && rsp.conflict_valid &&
                        rsp.conflict_addr == r.x,
               "%s: TXEND ABORTED at depth %d cause %s conflict %d at 0x%llx", what, rsp.depth,
               cause_name(rsp.cause), int(rsp.conflict_valid), (unsigned long long)rsp.conflict_addr);
      if (r.kind == KIND_TRACKED_READ)
        EXPECT(env, !committed, "%s: TXEND returned OK although an SNP_INV of a line it had read was answered", what);
    }
    tally.add(measured, std::string(committed ? "store kept" : "aborted") + ", " + std::to_string(upgrades) +
                            " UPGRADE and " + std::to_string(uniques) + " RD_UNIQUE" +
                            (writer.wrote() ? ", line rewritten by the snooper" : ""));
    EXPECT(env, upgrades + uniques >= 1 || !committed, "%s: the store was performed without a request for ownership",
           what);
    env.wait_idle();
    // An SNP_INV answered without data came before the store was performed,
    // and the snooper's word is then the one the store lands on
    const uint64_t base = writer.wrote() ? writer.value() : old_word;
    const uint64_t want = committed ? merge_bytes(base, r.value(), r.mask()) : base;
    OpP look = env.do_load(1, r.x + 8);
    EXPECT(env, look->ld_rsp.status != LD_OK || look->ld_rsp.data == want,
           "%s: the word reads 0x%llx, 0x%llx expected", what, (unsigned long long)look->ld_rsp.data,
           (unsigned long long)want);
  }
  writer.disarm();
  memory_matches(env, r.x, 3, what);
}

}  // namespace

// Line X is shared, and thread 0's store to it, which needs an UPGRADE, is
// accepted from 12 cycles before to 12 cycles after an SNP_INV of X. An
// UPGRADE whose line was invalidated meanwhile is answered with data (rule 4
// of section 7.5), so the store must land on the current line, and a plain
// store must never be lost. A tracked store without R may commit or abort
// (order free); after a tracked read of X the snoop must abort. SNP_SHARED
// reaches the L1 only once it owns X.
STV_TEST(race_upgrade_snoop) {
  bring_up(env);
  env.home.config().grant_e_alone = false;
  PortWatch watch(env);
  SnoopWrite writer(env);
  Tally tally;
  const struct {
    int kind;
    int snoop;
  } kinds[] = {{KIND_PLAIN, SNP_INV}, {KIND_PLAIN, SNP_SHARED}, {KIND_TRACKED, SNP_INV}, {KIND_TRACKED_READ, SNP_INV}};
  int index = 0;
  for (const auto& k : kinds)
    for (int offset = -kRaceReach; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index) {
      Round r;
      r.index = index;
      r.offset = offset;
      r.kind = k.kind;
      r.snoop = k.snoop;
      r.x = kBase + kLineBytes * uint64_t(index);
      run_round(env, watch, writer, r, tally);
    }
  tally.print("race_upgrade_snoop");
}

// The plain and tracked series with the block reset in the cycle after the
// later event
STV_TEST(race_upgrade_snoop_reset) {
  bring_up(env);
  env.home.config().grant_e_alone = false;
  PortWatch watch(env);
  SnoopWrite writer(env);
  Tally tally;
  int index = 0;
  for (int kind : {KIND_PLAIN, KIND_TRACKED})
    for (int offset = -kRaceReach; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index) {
      Round r;
      r.index = index;
      r.offset = offset;
      r.kind = kind;
      r.reset_after = 1;
      r.x = kBase + 0x10000 + kLineBytes * uint64_t(index);
      run_round(env, watch, writer, r, tally);
    }
  tally.print("race_upgrade_snoop_reset");
}
