// =============================================================================
// inject_flash_parity.cpp : state-word upsets met by a commit or abort flash
// =============================================================================
#include <cstdio>
#include <functional>
#include <map>
#include <vector>

#include "copy_steps.h"
#include "inject.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kFlashBase = 0x80d00000ull;
constexpr int kLastDelay = 8;

// Line A takes the upset, line B is a second write-set line of thread 0,
// line C is read by thread 1 and line Z, in B's set, is read by thread 0 for
// a snoop to find. A, B and C are in three sets, none of them set 0, which
// the TX operations look up with their zero address.
uint64_t round_line(int region, int round) {
  const uint64_t set = uint64_t(1 + 42 * region + round % 42);
  return kFlashBase + 0x100000 * uint64_t(region) + uint64_t(kSets) * kLineBytes * uint64_t(round) + kLineBytes * set;
}

uint32_t err_class(uint32_t status) { return (status >> 4) & 15; }
uint32_t err_unit(uint32_t status) { return (status >> 8) & 7; }
uint32_t err_set(uint32_t status) { return (status >> 24) & 0x7f; }
bool err_addr_valid(uint32_t status) { return (status >> 2) & 1; }

// Counters read around one round
struct Counts {
  uint32_t parity = 0;
  uint32_t abort0 = 0;
  uint32_t abort1 = 0;
  uint32_t commit0 = 0;

  void take(Env& env) {
    parity = read(env, reg::cnt_err(reg::kStateParity));
    abort0 = read(env, reg::cnt_abort(0, CAUSE_TXS_PARITY));
    abort1 = read(env, reg::cnt_abort(1, CAUSE_TXS_PARITY));
    commit0 = read(env, reg::kCntCommit0);
  }
};

// The access whose state write takes the flip, and the flipped bit
enum Upset {
  kStoreParity,    // thread 0's store sets W0, parity inverted
  kStoreLosesW0,   // thread 0's store to a line it read, W0 inverted away
  kLoadParity,     // thread 0's load sets R0, parity inverted
  kLoadGainsW0,    // thread 0's load of a dirty line sets R0, W0 inverted on
  kSiblingParity,  // thread 1's load of a line thread 0 read sets R1, parity inverted
  kSiblingGainsW0, // as above on a dirty line, W0 inverted on
  kSnoopParity,    // as kStoreParity, flashed by a snoop abort
  kSnoopLosesW0,   // as kStoreLosesW0, flashed by a snoop abort
  kUpsets
};

const char* kUpsetName[] = {
    "store, parity",
    "store, W0 lost",
    "load, parity",
    "load, W0 gained",
    "sibling load, parity",
    "sibling load, W0 gained",
    "snoop flash, parity",
    "snoop flash, W0 lost",
};

bool by_sibling(int upset) { return upset == kSiblingParity || upset == kSiblingGainsW0; }
bool by_snoop(int upset) { return upset == kSnoopParity || upset == kSnoopLosesW0; }
bool loses_w0(int upset) { return upset == kStoreLosesW0 || upset == kSnoopLosesW0; }

const char* kKind[] = {"commit", "abort"};

struct Round {
  int index = 0;
  int upset = kStoreParity;
  int kind = 0;  // 0: TXEND, 1: TXABORT
  int delay = 0;
};

// What the ports showed of one round
struct Seen {
  bool landed = false;
  bool dropped = false;  // the snoop abort came first, so the store to A was dropped
  uint64_t access = 0;   // acceptance of the access that wrote the upset
  uint64_t write = 0;    // cycle of the flipped write, two before irq_o rose
  uint64_t flash = 0;    // cycle before the TXEND or TXABORT response, or the snoop's note
  uint64_t note[2] = {0, 0};
  int cause[2] = {CAUSE_NONE, CAUSE_NONE};
  int notes[2] = {0, 0};

  // The flops held the upset while thread 0's flash cleared A
  bool in_flash() const { return write + 1 <= flash; }
  // A TXS_PARITY note came in or before the cycle of the flash
  bool before_flash() const {
    return (notes[0] && cause[0] == CAUSE_TXS_PARITY && note[0] <= flash) || (notes[1] && note[1] <= flash);
  }
};

class FlashRounds {
 public:
  explicit FlashRounds(Env& env) : env_(env), watch_(env), log_(env, watch_), chained_(env.core.on_abort) {
    auto sample = watch_.each_cycle;
    watch_.each_cycle = [this, sample](uint64_t cycle) {
      sample(cycle);
      if (env_.out_.irq && !irq_rise_) irq_rise_ = cycle;
    };
    env.core.on_abort = [this](uint64_t cycle, const AbortNote& note) {
      chained_(cycle, note);
      const int t = note.thread & 1;
      if (!seen_.notes[t]++) {
        seen_.note[t] = cycle;
        seen_.cause[t] = note.cause;
      }
    };
  }
  ~FlashRounds() { env_.core.on_abort = chained_; }

  Seen run(const Round& r);

 private:
  void check_aborts(const OpP& end, const OpP& close, const Counts& before, const Counts& after);
  void check_own_end(const Round& r, const OpP& end, const Counts& before, const Counts& after);
  void check_dropped(const OpP& end, const OpP& reload, uint64_t a);
  void check_log(uint64_t a);
  void check_lines(uint64_t a, uint64_t b, uint64_t c, uint64_t from, const OpP& reload, bool committed);

  Env& env_;
  PortWatch watch_;
  WritebackLog log_;
  std::function<void(uint64_t, const AbortNote&)> chained_;
  Seen seen_;
  uint64_t irq_rise_ = 0;
  char label_[80] = {0};
};

Seen FlashRounds::run(const Round& r) {
  Env& env = env_;
  const uint64_t a = round_line(0, r.index);
  const uint64_t b = round_line(1, r.index);
  const uint64_t c = round_line(2, r.index);
  const uint64_t z = b + 0x40000;
  const uint64_t tag = uint64_t(r.index) << 8;
  snprintf(label_, sizeof label_, "round %d (%s, %s, delay %d)", r.index, kUpsetName[r.upset], kKind[r.kind],
           r.delay);

  // A and B exclusive, A dirty with committed data when the flip adds W0,
  // B in thread 0's write set, A in its read set when another access writes
  // the upset
  env.do_load(0, a);
  if (r.upset == kLoadGainsW0 || r.upset == kSiblingGainsW0) env.do_store(0, a, 0x4d00000000000000ull | tag);
  env.do_load(0, b);
  env.do_tx(0, OP_TXBEGIN);
  env.do_store(0, b, 0x4b00000000000000ull | tag);
  if (loses_w0(r.upset) || by_sibling(r.upset)) env.do_load(0, a);
  if (by_snoop(r.upset)) env.do_load(0, z);

  // C read by thread 1 on both load ports, which moves them off A's set
  env.do_tx(1, OP_TXBEGIN);
  OpP c0 = env.core.load(1, c, SIZE_8, 0);
  OpP c1 = env.core.load(1, c + 8, SIZE_8, 1);
  env.wait(c0);
  env.wait(c1);
  env.do_tx(0, OP_TXSTAT);

  env.apb_write(reg::kErrStatus, 1);
  Counts before;
  before.take(env);
  const uint64_t from = env.cycle();
  const int position = loses_w0(r.upset) || r.upset == kLoadGainsW0 || r.upset == kSiblingGainsW0 ? 0 : 8;
  if (!arm(env, reg::kInjState, 1, position, position)) return Seen();
  irq_rise_ = 0;

  // The access to A that writes the upset and the flash. A load behind a
  // load of A takes its port's lookup off A's set. Thread 0's own access
  // comes first and its flash is swept behind it, while the sibling's load
  // is swept around a flash presented 4 cycles after the start. The snoop of
  // Z is made ready from 6 cycles before the store to 2 after it.
  seen_ = Seen();
  const uint64_t start = env.cycle() + 1;
  OpP access;
  OpP end;
  if (by_snoop(r.upset)) {
    access = env.core.store(0, a, 0x4a00000000000000ull | tag);
    access->not_before = start + 6;
    env.home.send_snoop_to_l1(SNP_INV, line_of(z), start + uint64_t(r.delay));
  } else if (by_sibling(r.upset)) {
    access = env.core.load(1, a, SIZE_8, 1);
    access->not_before = start + uint64_t(r.delay);
    env.core.load(1, c + 16, SIZE_8, 1)->not_before = start + uint64_t(r.delay) + 1;
    end = env.core.txop(0, r.kind == 0 ? OP_TXEND : OP_TXABORT, false, 7);
    end->not_before = start + 4;
  } else {
    if (r.upset == kStoreParity || r.upset == kStoreLosesW0) {
      access = env.core.store(0, a, 0x4a00000000000000ull | tag);
    } else {
      access = env.core.load(0, a, SIZE_8, 0);
      env.core.load(0, b, SIZE_8, 0)->not_before = start + 1;
    }
    access->not_before = start;
    end = env.core.txop(0, r.kind == 0 ? OP_TXEND : OP_TXABORT, false, 7);
    end->not_before = start + 1 + uint64_t(r.delay);
  }

  // INJ_CTRL.ARM is polled until the flash has answered. The snoop abort's
  // flash is the cycle before thread 0's note, and TXABORT then closes it.
  uint64_t armed_until = 0;
  auto flashed = [&] { return end ? end->done : seen_.notes[0] > 0; };
  while (!flashed() && !Log::get().stopped() && env.cycle() < start + 400)
    if (read(env, reg::kInjCtrl) & reg::kInjArm) armed_until = env.cycle();
  if (!end) {
    if (!env.run_until(flashed, 100, "thread 0's abort note")) return Seen();
    seen_.flash = seen_.note[0] - 1;
    end = env.core.txop(0, OP_TXABORT);
  }
  if (!env.wait(end, 400)) return Seen();
  if (!seen_.flash) seen_.flash = end->done_cycle - 1;
  OpP reload = env.core.load(0, a);

  // A sibling load swept past the flash can write A after the TXEND answer,
  // and ARM clears two cycles after the flipped write
  env.wait(access, 2000);
  env.run(2);
  seen_.landed = !(read(env, reg::kInjCtrl) & reg::kInjArm);
  env.apb_write(reg::kInjCtrl, 0);
  seen_.access = access->accept_cycle;
  env.run_until([&] { return irq_rise_ != 0; }, 100, "irq_o for INJ_DONE");
  seen_.write = irq_rise_ - 3;
  if (by_snoop(r.upset) && seen_.flash < seen_.write) {
    seen_.dropped = true;
    check_dropped(end, reload, a);
    return seen_;
  }
  env.ref.state_upset(0, line_of(a), seen_.write);
  env.ref.state_upset(1, line_of(a), seen_.write);

  // Thread 1 closes once its note has come
  env.run_until([&] { return seen_.notes[1] > 0; }, 400, "thread 1's abort note");
  OpP close = env.do_tx(1, OP_TXEND);
  env.wait(reload, 2000);
  env.wait_idle(10000);
  env.run_until([&] { return log_.first(REQ_WB_FULL, line_of(a), from) != nullptr; }, 400, "the WB_FULL of line A");
  const WritebackLog::Entry* full = log_.first(REQ_WB_FULL, line_of(a), from);
  env.run_until([&] { return full && full->answered != 0; }, 400, "the RSP_COMP of A's WB_FULL");
  env.wait_idle(10000);
  Counts after;
  after.take(env);

  printf("inject_flash_parity: %-55s access %llu, ARM seen until %llu, write %llu, %s %llu, flash %llu, notes %llu "
         "%s and %llu %s, WB_FULL %llu poison 0x%02x\n",
         label_, (unsigned long long)seen_.access, (unsigned long long)armed_until, (unsigned long long)seen_.write,
         op_name(end->st.op),
         (unsigned long long)end->accept_cycle, (unsigned long long)seen_.flash, (unsigned long long)seen_.note[0],
         cause_name(seen_.cause[0]), (unsigned long long)seen_.note[1], cause_name(seen_.cause[1]),
         full ? (unsigned long long)full->sent : 0ull, full ? full->data.poison : 0);
  if (!seen_.landed) {
    STV_FAIL(env.cycle(), "%s: the armed flip did not land on the access to A", label_);
    return seen_;
  }

  // A write in or after the cycle of the flash only meets thread 1
  if (seen_.in_flash()) {
    check_aborts(end, close, before, after);
  } else {
    EXPECT(env, by_sibling(r.upset) || by_snoop(r.upset),
           "%s: the upset was written in cycle %llu, after the flash in cycle %llu", label_,
           (unsigned long long)seen_.write, (unsigned long long)seen_.flash);
    check_own_end(r, end, before, after);
  }
  check_log(a);
  check_lines(a, b, c, from, reload, end->tx_rsp.status == TX_OK);
  return seen_;
}

// The snoop aborted thread 0 before the flipped write, so the store to A is
// dropped and the flip lands on a later write, such as the snoop's own
// invalidate of Z. Thread 0's abort is judged, and A must not be the line
// logged.
void FlashRounds::check_dropped(const OpP& end, const OpP& reload, uint64_t a) {
  Env& env = env_;
  env.run(20);
  env.do_tx(1, OP_TXEND);
  env.wait(end, 400);
  env.wait(reload, 2000);
  env.wait_idle(10000);
  const uint64_t logged = err_addr(env);
  printf("inject_flash_parity: %-55s snoop abort in cycle %llu, store to A accepted in cycle %llu and dropped, "
         "flip written in cycle %llu to 0x%llx\n",
         label_, (unsigned long long)seen_.flash, (unsigned long long)seen_.access, (unsigned long long)seen_.write,
         (unsigned long long)logged);
  EXPECT(env, seen_.notes[0] == 1 && seen_.cause[0] == CAUSE_CONFLICT_EXT,
         "%s: thread 0 had %d abort notes, the first with %s, one CONFLICT_EXT note expected", label_, seen_.notes[0],
         cause_name(seen_.cause[0]));
  EXPECT(env, logged != a,
         "%s: the store to A accepted in cycle %llu wrote the flip into A's state word in cycle %llu, after the snoop "
         "abort in cycle %llu",
         label_, (unsigned long long)seen_.access, (unsigned long long)seen_.write, (unsigned long long)seen_.flash);
}

// Thread 0 ends by its own operation or the snoop, and thread 1 alone aborts
// with TXS_PARITY
void FlashRounds::check_own_end(const Round& r, const OpP& end, const Counts& before, const Counts& after) {
  Env& env = env_;
  const int cause = by_snoop(r.upset) ? CAUSE_CONFLICT_EXT : r.kind == 0 ? CAUSE_NONE : CAUSE_EXPLICIT;
  const int status = r.kind == 0 ? TX_OK : TX_ABORTED;
  EXPECT(env, end->tx_rsp.status == status && seen_.notes[0] == (r.kind == 0 ? 0 : 1) && seen_.cause[0] == cause,
         "%s: %s returned %d with %d notes (%s) for an upset written after the flash, %d and %s expected", label_,
         op_name(end->st.op), end->tx_rsp.status, seen_.notes[0], cause_name(seen_.cause[0]), status,
         cause_name(cause));
  EXPECT(env, seen_.notes[1] == 1 && seen_.cause[1] == CAUSE_TXS_PARITY,
         "%s: thread 1 had %d abort notes (%s), one TXS_PARITY note expected", label_, seen_.notes[1],
         cause_name(seen_.cause[1]));
  EXPECT(env, after.parity == before.parity + 1 && after.abort0 == before.abort0 &&
                  after.abort1 == before.abort1 + 1 && after.commit0 == before.commit0 + (r.kind == 0 ? 1 : 0),
         "%s: STATE_PARITY +%u, TXS_PARITY aborts +%u and +%u, thread 0 commits +%u after an upset written after the "
         "flash",
         label_, after.parity - before.parity, after.abort0 - before.abort0, after.abort1 - before.abort1,
         after.commit0 - before.commit0);
}

// Both threads abort once with TXS_PARITY, and thread 0 does not commit
void FlashRounds::check_aborts(const OpP& end, const OpP& close, const Counts& before, const Counts& after) {
  Env& env = env_;
  const TxRsp& ended = end->tx_rsp;
  EXPECT(env, ended.status == TX_ABORTED && ended.depth == 0 && ended.cause == CAUSE_TXS_PARITY,
         "%s: %s returned status %d depth %d cause %s, ABORTED at depth 0 with TXS_PARITY expected", label_,
         op_name(end->st.op), ended.status, ended.depth, cause_name(ended.cause));
  EXPECT(env, seen_.notes[0] == 1 && seen_.cause[0] == CAUSE_TXS_PARITY,
         "%s: thread 0 had %d abort notes, the first with %s, one TXS_PARITY note expected", label_, seen_.notes[0],
         cause_name(seen_.cause[0]));
  EXPECT(env, seen_.notes[1] == 1 && seen_.cause[1] == CAUSE_TXS_PARITY && close->tx_rsp.status == TX_ABORTED &&
                  close->tx_rsp.cause == CAUSE_TXS_PARITY,
         "%s: thread 1 had %d abort notes (%s) and closed with %d cause %s, TXS_PARITY expected", label_,
         seen_.notes[1], cause_name(seen_.cause[1]), close->tx_rsp.status, cause_name(close->tx_rsp.cause));
  EXPECT(env, after.parity == before.parity + 1 && after.abort0 == before.abort0 + 1 &&
                  after.abort1 == before.abort1 + 1 && after.commit0 == before.commit0,
         "%s: STATE_PARITY +%u, TXS_PARITY aborts +%u and +%u, thread 0 commits +%u, 1, 1, 1 and 0 expected", label_,
         after.parity - before.parity, after.abort0 - before.abort0, after.abort1 - before.abort1,
         after.commit0 - before.commit0);
}

// One STATE_PARITY event with A's set and line address
void FlashRounds::check_log(uint64_t a) {
  Env& env = env_;
  const uint32_t status = read(env, reg::kErrStatus);
  const uint64_t logged = err_addr(env);
  const uint32_t overflow = read(env, reg::kErrOverflow);
  EXPECT(env, (status & 1) && err_class(status) == uint32_t(reg::kStateParity) && err_unit(status) == 3 &&
                  err_addr_valid(status) && err_set(status) == uint32_t(set_of_line(line_of(a))) && logged == a &&
                  overflow == 0,
         "%s: ERR_STATUS 0x%08x ERR_ADDR 0x%llx ERR_OVERFLOW %u, STATE_PARITY of TXS at set %d and 0x%llx expected",
         label_, status, (unsigned long long)logged, overflow, set_of_line(line_of(a)), (unsigned long long)a);
}

// A leaves once as a poisoned WB_FULL and is then read again from memory,
// poisoned. B and C keep their pre-transaction data and never leave.
void FlashRounds::check_lines(uint64_t a, uint64_t b, uint64_t c, uint64_t from, const OpP& reload, bool committed) {
  Env& env = env_;
  if (Log::get().stopped()) return;
  const WritebackLog::Entry* full = log_.first(REQ_WB_FULL, line_of(a), from);
  EXPECT(env, full && full->data.poison == 0xff && log_.of(line_of(a), from).size() == 1,
         "%s: A left in %zu writebacks, the WB_FULL with poison mask 0x%02x, one WB_FULL with every word poisoned "
         "expected",
         label_, log_.of(line_of(a), from).size(), full ? full->data.poison : 0);
  EXPECT(env, env.home.memory(line_of(a)).poison == 0xff, "%s: memory of A has poison mask 0x%02x, 0xff expected",
         label_, env.home.memory(line_of(a)).poison);

  // The R update of a sibling load reaches the state flops at the end of its
  // T+2, so a reload accepted before that cycle compares the clean word and
  // hits before the flip is held.
  if (reload->accept_cycle < seen_.write) {
    const uint64_t want = env.serial.committed(a);
    EXPECT(env, reload->done && reload->ld_rsp.status == LD_OK && reload->ld_rsp.data == want,
           "%s: a load of A accepted in cycle %llu, before the flipped write in cycle %llu, returned %s 0x%llx, "
           "OK 0x%llx expected",
           label_, (unsigned long long)reload->accept_cycle, (unsigned long long)seen_.write,
           status_name(reload->ld_rsp.status), (unsigned long long)reload->ld_rsp.data, (unsigned long long)want);
  } else {
    EXPECT(env, reload->done && reload->ld_rsp.status == LD_POISON && watch_.reads(line_of(a), seen_.flash) == 1,
           "%s: a load of A presented after the flash returned %s after %d replays and %d reads of A, LD_POISON "
           "from one read expected",
           label_, status_name(reload->ld_rsp.status), reload->replays, watch_.reads(line_of(a), seen_.flash));
  }

  for (uint64_t line : {b, c}) {
    OpP load = env.do_load(0, line);
    const uint64_t want = env.serial.committed(line);
    EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
           "%s: load of 0x%llx returned %s 0x%llx, 0x%llx expected", label_, (unsigned long long)line,
           status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
    EXPECT(env, log_.of(line_of(line), from).empty(), "%s: line 0x%llx was written back", label_,
           (unsigned long long)line);
    if (committed && line == b) continue;
    const LineData& held = env.home.memory(line_of(line));
    EXPECT(env, held.poison == 0 && held.word[0] == want,
           "%s: memory of 0x%llx holds 0x%llx poison 0x%02x, 0x%llx expected", label_, (unsigned long long)line,
           (unsigned long long)held.word[0], held.poison, (unsigned long long)want);
  }
  env.wait_idle(10000);
}

}  // namespace

// =============================================================================
// Upset met by the flash
// =============================================================================
// Thread 1 reads C inside a transaction, and thread 0 holds B in its write
// set. With a state-word flip armed, one access writes A's state word: a
// store or a load of thread 0, or a load of thread 1 while thread 0 has read
// A. The flip inverts the parity bit, takes W0 away from a line thread 0 read,
// or adds W0 to a dirty line it reads. The other lookups sit on other sets
// and the scrubber is off. Thread 0's TXEND or TXABORT is swept 1 to 9
// cycles behind its own access (the core model holds it until the loads have
// answered), and the sibling's load is swept from 4 cycles before to 4 after
// a flash presented at a fixed cycle. For an abort flash of a write-set line,
// an SNP_INV of line Z, which thread 0 has read, is swept from 6 cycles
// before thread 0's store to A to 2 cycles after it.
//
// The write is taken to be three cycles before irq_o rises for INJ_DONE, and
// the flash to be the cycle before the TXEND or TXABORT response, or before
// the snoop's abort note. A flash after the write clears A while the flops
// hold the upset, so both threads must abort with TXS_PARITY. The flash
// meets the upset when no TXS_PARITY note has come by then, and both notes
// must then come in the next cycle. A write in or after the cycle of the
// flash meets thread 1 alone, and a snoop abort before the write drops the
// store, so the flip lands elsewhere. Every other round must log A, write it
// back once poisoned and read it again poisoned, and B and C keep their data.
// A reload accepted before the flipped write hits A with its clean data.
//
// Rounds whose notes came before their flash show how soon thread 1 aborts
// without one. Each flash kind must also meet the upset in the first cycle in
// which the flops hold it, which no other reader can come before.
STV_TEST(inject_flash_parity) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  env.apb_write(reg::kCtrl, 0);
  env.apb_write(reg::kIrqEnable, reg::kIrqInjDone);
  FlashRounds rounds(env);

  std::vector<std::pair<Round, Seen>> done;
  int index = 0;
  for (int upset = 0; upset < kUpsets; ++upset) {
    for (int kind = by_snoop(upset) ? 1 : 0; kind < 2; ++kind) {
      for (int delay = 0; delay <= kLastDelay && !Log::get().stopped(); ++delay) {
        Round r;
        r.index = index++;
        r.upset = upset;
        r.kind = kind;
        r.delay = delay;
        done.emplace_back(r, rounds.run(r));
      }
    }
  }

  // A stopped run has no complete sweep to judge
  if (Log::get().stopped()) return;

  // Cycles from the write to the abort of thread 1 when nothing flashed A
  std::map<int, uint64_t> unflashed;
  for (const auto& [r, seen] : done) {
    if (!seen.landed || !seen.in_flash() || !seen.before_flash() || !seen.notes[1]) continue;
    const uint64_t distance = seen.note[1] - 1 - seen.write;
    auto it = unflashed.find(r.upset);
    if (it == unflashed.end() || distance < it->second) unflashed[r.upset] = distance;
  }

  int placed[2] = {0, 0};
  int first_cycle[2] = {0, 0};
  int early[2] = {0, 0};
  int after[2] = {0, 0};
  int dropped = 0;
  for (const auto& [r, seen] : done) {
    dropped += seen.dropped;
    if (seen.dropped || !seen.landed) continue;
    if (!seen.in_flash()) {
      ++after[r.kind];
      continue;
    }
    if (seen.before_flash()) {
      ++early[r.kind];
      continue;
    }
    const bool first = seen.flash == seen.write + 1;
    ++placed[r.kind];
    first_cycle[r.kind] += first;
    printf("inject_flash_parity: round %d (%s, %s, delay %d): write %llu, flash %llu, notes %llu and %llu: %s\n",
           r.index, kUpsetName[r.upset], kKind[r.kind], r.delay, (unsigned long long)seen.write,
           (unsigned long long)seen.flash, (unsigned long long)seen.note[0], (unsigned long long)seen.note[1],
           first ? "flash in the first cycle of the upset" : "flash in a later cycle");
    EXPECT(env, seen.note[0] == seen.flash + 1 && seen.note[1] == seen.flash + 1,
           "round %d (%s, %s, delay %d): upset written in cycle %llu, flash in cycle %llu, notes in cycles %llu and "
           "%llu, both in cycle %llu expected",
           r.index, kUpsetName[r.upset], kKind[r.kind], r.delay, (unsigned long long)seen.write,
           (unsigned long long)seen.flash, (unsigned long long)seen.note[0], (unsigned long long)seen.note[1],
           (unsigned long long)(seen.flash + 1));
  }
  for (const auto& [upset, distance] : unflashed)
    printf("inject_flash_parity: %s: without a flash thread 1 aborts %llu cycles after the write\n",
           kUpsetName[upset], (unsigned long long)distance);

  printf("inject_flash_parity: %zu rounds; commit flash placed %d (first cycle %d), found before %d, written after "
         "%d; abort flash placed %d (first cycle %d), found before %d, written after %d; store dropped by the snoop "
         "abort %d\n",
         done.size(), placed[0], first_cycle[0], early[0], after[0], placed[1], first_cycle[1], early[1], after[1],
         dropped);
  EXPECT(env, placed[0] > 0, "no round placed the upset on a commit flash");
  EXPECT(env, placed[1] > 0, "no round placed the upset on an abort flash");
  EXPECT(env, first_cycle[0] > 0, "no commit flash met the upset in the first cycle the flops held it");
  EXPECT(env, first_cycle[1] > 0, "no abort flash met the upset in the first cycle the flops held it");
}
