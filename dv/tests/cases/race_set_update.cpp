// =============================================================================
// race_set_update.cpp : lookups of a set around its line-state updates
// =============================================================================
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase      = 0x83000000ull;
constexpr uint64_t kSetStride = uint64_t(kSets) * kLineBytes;
constexpr int      kFirst     = -4;
constexpr int      kLast      = 8;
constexpr int      kUpdated   = 7;   // line of the snoop and the flash
constexpr int      kFilled    = 8;   // line of the install

enum Update { SNOOP_INV, INSTALL, COMMIT, ROLLBACK };

const char* update_name(int update) {
  switch (update) {
    case SNOOP_INV: return "SNP_INV of line U";
    case INSTALL:   return "fill of a ninth line U";
    case COMMIT:    return "sibling's TXEND over its W line U";
    default:        return "sibling's TXABORT over its W line U";
  }
}

uint64_t line_addr(int set, int index) { return kBase + kLineBytes * uint64_t(set) + kSetStride * uint64_t(index); }

// Reads of lines of the set at the port, from a cycle on
class SetWire {
 public:
  explicit SetWire(Env& env) : env_(env) {
    env.per_cycle = [this](uint64_t c) {
      const DutOutputs& out = env_.out_;
      if (out.req_valid && !out.req.resend && out.req.op <= REQ_UPGRADE) reads.push_back({c, out.req.line});
    };
  }
  ~SetWire() { env_.per_cycle = nullptr; }
  int count(uint64_t addr, uint64_t from) const {
    int n = 0;
    for (const auto& r : reads) n += r.second == line_of(addr) && r.first >= from;
    return n;
  }
  std::vector<std::pair<uint64_t, uint64_t>> reads;

 private:
  Env& env_;
};

struct Round {
  int index = 0;
  int offset = 0;
  int update = SNOOP_INV;
  int thread = 0;  // the thread that looks the set up
  int set = 0;
  int target[3] = {1, 2, 3};  // port 0 load, port 1 load, store
  int checked = 0;            // lookup whose R or W bit is checked by a snoop
};

Round make(int index, int offset, int update, int thread) {
  Round r;
  r.index = index;
  r.offset = offset;
  r.update = update;
  r.thread = thread;
  r.set = 1 + index;
  const int updated = update == INSTALL ? kFilled : kUpdated;
  if (index % 4 < 3) r.target[index % 4] = updated;
  r.checked = (index / 4) % 3;
  return r;
}

void run_round(Env& env, SetWire& wire, const Round& r, Tally& tally) {
  const int t = r.thread;
  const int owner = 1 - t;
  const bool flash = r.update == COMMIT || r.update == ROLLBACK;
  const int updated = r.update == INSTALL ? kFilled : kUpdated;
  const uint64_t u = line_addr(r.set, updated);
  char what[220];

  // Eight clean lines in the set
  for (int i = 0; i < kWays; ++i) env.core.load(i & 1, line_addr(r.set, i));
  settle(env);

  // The sibling owns U in a transaction for the flash rounds
  if (flash) {
    env.do_tx(owner, OP_TXBEGIN);
    env.do_load(owner, line_addr(r.set, 0) + 16);
    env.do_store(owner, u, 0x6600000000000000ull | uint64_t(r.index));
    env.do_tx(owner, OP_TXSTAT);
  }
  env.do_tx(t, OP_TXBEGIN);

  // The update at the base cycle, the three lookups `offset` cycles later
  FillHold hold(env);
  OpP fill;
  if (r.update == INSTALL) {
    hold.arm(u);
    fill = env.core.load(owner, u + 24);
    if (!hold.wait_held()) return;
  }
  const uint64_t from = env.cycle();
  uint64_t base = 0;
  OpP loads[2];
  OpP store;
  OpP closer;
  place(
      env, r.offset,
      [&] {
        base = env.cycle();
        if (r.update == SNOOP_INV) env.home.send_snoop_to_l1(SNP_INV, line_of(u), base);
        if (r.update == INSTALL) hold.release();
        if (r.update == COMMIT) closer = env.core.txop(owner, OP_TXEND);
        if (r.update == ROLLBACK) closer = env.core.txop(owner, OP_TXABORT, false, uint8_t(r.index));
      },
      [&] {
        for (int p = 0; p < 2; ++p)
          loads[p] = env.core.load(t, line_addr(r.set, r.target[p]) + 8 * uint64_t(p), SIZE_8, p);
        store = env.core.store(t, line_addr(r.set, r.target[2]) + 40, 0x7700000000000000ull | uint64_t(r.index));
      });
  for (const OpP& load : loads) env.wait(load, 4000);
  env.wait(store, 4000);
  if (closer) env.wait(closer, 4000);
  if (fill) env.wait(fill, 4000);
  env.do_tx(t, OP_TXSTAT);
  env.wait_idle();
  if (Log::get().stopped()) return;

  const int measured = int(long(loads[0]->first_accept) - long(base));
  snprintf(what, sizeof what, "round %d (thread %d looks up lines %d, %d and %d of set %d %d cycles after the %s)",
           r.index, t, r.target[0], r.target[1], r.target[2], r.set, measured, update_name(r.update));

  // Lines other than U hit, except the one line an install may evict
  int reread = 0;
  for (int k = 0; k < 3; ++k) {
    if (r.target[k] == updated) continue;
    const int reads = wire.count(line_addr(r.set, r.target[k]), from);
    reread += reads;
    if (r.update != INSTALL)
      EXPECT(env, reads == 0, "%s: line %d, resident and not updated, was read again %d times", what, r.target[k],
             reads);
  }
  EXPECT(env, reread <= 1, "%s: %d lines of the set other than U were read again", what, reread);
  for (int p = 0; p < 2; ++p)
    EXPECT(env, loads[p]->ld_rsp.status == LD_OK || loads[p]->ld_rsp.status == LD_ABORTED,
           "%s: the load on port %d returned %s", what, p, status_name(loads[p]->ld_rsp.status));
  if (flash) {
    const TxRsp& rsp = closer->tx_rsp;
    tally.add(measured, std::string(rsp.status == TX_OK ? "owner committed" : "owner aborted") + ", cause " +
                            cause_name(rsp.cause));
  }

  // R and W of the looking thread: snoops of lines it did not touch leave it
  // alone, and a snoop of one line it touched aborts it
  if (env.ref.thread(t).doomed) {
    tally.add(measured, "looking thread aborted by the update");
    env.do_tx(t, OP_TXABORT);
  } else {
    std::vector<uint64_t> untouched;
    for (int i = 4; i < kUpdated; ++i) untouched.push_back(line_addr(r.set, i));
    for (uint64_t line : untouched) env.home.send_snoop_to_l1(SNP_INV, line_of(line), env.cycle());
    env.wait_idle();
    EXPECT(env, !env.ref.thread(t).doomed, "%s: an SNP_INV of lines 4 to 6, which thread %d never touched, aborted it",
           what, t);
    const uint64_t checked = line_addr(r.set, r.target[r.checked]);
    env.home.send_snoop_to_l1(SNP_INV, line_of(checked), env.cycle());
    env.run_until([&] { return env.ref.thread(t).doomed; }, 400, "the abort by the snoop of a touched line");
    OpP abort = env.do_tx(t, OP_TXABORT);
    EXPECT(env, abort->tx_rsp.cause == CAUSE_CONFLICT_EXT && abort->tx_rsp.conflict_addr == checked,
           "%s: after an SNP_INV of line %d (%s) thread %d ended with cause %s at 0x%llx", what, r.target[r.checked],
           r.checked == 2 ? "stored" : "loaded", t, cause_name(abort->tx_rsp.cause),
           (unsigned long long)abort->tx_rsp.conflict_addr);
    tally.add(measured, r.checked == 2 ? "W bit found" : "R bit found");
  }
  if (flash && env.ref.thread(owner).depth > 0) env.do_tx(owner, OP_TXABORT);
  env.wait_idle();
  memory_matches(env, std::vector<uint64_t>{u, line_addr(r.set, r.target[2])}, kLineWords, what);
}

void series(Env& env, const char* test, int update) {
  bring_up(env);
  env.home.config().beat_swap = 0.0;
  SetWire wire(env);
  Tally tally;
  int index = 0;
  for (int thread = 0; thread < kThreads; ++thread)
    for (int pass = 0; pass < 2; ++pass)
      for (int offset = kFirst; offset <= kLast && !Log::get().stopped(); ++offset, ++index)
        run_round(env, wire, make(index, offset, update, thread), tally);
  tally.print(test);
}

}  // namespace

// A set holds eight clean lines. Thread 0 or 1, in a transaction, loads a
// line of the set on each load port and stores to a third one, from 4 cycles
// before to 8 cycles after an update of line U of the set: an SNP_INV of U,
// the install of a ninth line U, or the sibling's commit or rollback flash
// over its W line U. One of the three lookups goes to U in three rounds of
// four. Lines that the update leaves alone must hit with their own data,
// loads must return their data by the serial image, and the thread's R and
// W bits must sit on the lines it touched: SNP_INV of three lines it did not
// touch must leave it running, and SNP_INV of a touched one must abort it
// with CONFLICT_EXT at that line.
STV_TEST(race_set_snoop_inv) { series(env, "race_set_snoop_inv", SNOOP_INV); }
STV_TEST(race_set_install) { series(env, "race_set_install", INSTALL); }
STV_TEST(race_set_commit) { series(env, "race_set_commit", COMMIT); }
STV_TEST(race_set_rollback) { series(env, "race_set_rollback", ROLLBACK); }
