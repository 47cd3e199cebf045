// =============================================================================
// inject_state_swap_back.cpp : state-word upsets on swap-backs and racing stores
// =============================================================================
#include <cstdio>
#include <functional>
#include <vector>

#include "copy_steps.h"
#include "inject.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase       = 0x83400000ull;
constexpr int      kSwapSet    = 20;   // A of round r in set kSwapSet + r
constexpr int      kSlowSet    = 60;   // the slow store of round r
constexpr int      kSpareSet   = 76;   // F, which takes a flip no round write took
constexpr int      kReadSet    = 94;   // thread 1's read line C
constexpr int      kCopySet    = 100;  // the lines whose copies fill the writeback buffer
constexpr int      kLatency    = 40;
constexpr int      kLoadReach  = 16;
constexpr int      kLandBound  = 400;
constexpr uint64_t kAbortBound = 400;
constexpr uint64_t kFlushBound = 4000;
constexpr uint64_t kOpBound    = 6000;

constexpr int kBitExclusive = 5;
constexpr int kBitValid     = 7;

// Lines of the swap-back cases, by set and way tag
uint64_t line_at(int set, int tag) { return kBase + kLineBytes * uint64_t(set) + kWayStride * uint64_t(tag); }

uint64_t swap_value(int word) { return 0x5b00000000000000ull | uint64_t(word); }

// Counters read around one upset
struct Counts {
  uint32_t parity = 0;
  uint32_t abort[2] = {0, 0};

  void take(Env& env) {
    parity = read(env, reg::cnt_err(reg::kStateParity));
    for (int t = 0; t < 2; ++t) abort[t] = read(env, reg::cnt_abort(t, CAUSE_TXS_PARITY));
  }
};

// =============================================================================
// Port sampling
// =============================================================================
// Abort notes and the rise of irq_o, which only INJ_DONE drives
class UpsetWatch {
 public:
  explicit UpsetWatch(Env& env) : env_(env), watch(env), log(env, watch), chained_(env.core.on_abort) {
    auto sample = watch.each_cycle;
    watch.each_cycle = [this, sample](uint64_t cycle) {
      sample(cycle);
      if (env_.out_.irq && !irq_high_ && !irq_rise) irq_rise = cycle;
      irq_high_ = env_.out_.irq;
      if (each_cycle) each_cycle(cycle);
    };
    env.core.on_abort = [this](uint64_t cycle, const AbortNote& note) {
      if (chained_) chained_(cycle, note);
      const int t = note.thread & 1;
      if (!notes[t]++) {
        note_cycle[t] = cycle;
        cause[t] = note.cause;
      }
    };
  }
  ~UpsetWatch() { env_.core.on_abort = chained_; }

  void start() {
    irq_rise = 0;
    for (int t = 0; t < 2; ++t) {
      notes[t] = 0;
      note_cycle[t] = 0;
      cause[t] = CAUSE_NONE;
    }
  }

  // The flipped write is three cycles ahead of the rise of irq_o
  uint64_t write() const { return irq_rise ? irq_rise - 3 : 0; }

  Env& env_;
  PortWatch watch;
  WritebackLog log;
  std::function<void(uint64_t)> each_cycle;
  uint64_t irq_rise = 0;
  int notes[2] = {0, 0};
  uint64_t note_cycle[2] = {0, 0};
  int cause[2] = {CAUSE_NONE, CAUSE_NONE};

 private:
  std::function<void(uint64_t, const AbortNote&)> chained_;
  bool irq_high_ = false;
};

void start_injection_run(Env& env) {
  bring_up(env);
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  env.apb_write(reg::kCtrl, 0);
  env.apb_write(reg::kIrqEnable, reg::kIrqInjDone);
  env.home.config().beat_swap = 0.0;
}

bool err_addr_valid(uint32_t status) { return (status >> 2) & 1; }

// =============================================================================
// Swap-back install
// =============================================================================
// Thread 0 writes A and then every way of A's set in a transaction, so A,
// the oldest write-set line, moves to the victim buffer
void write_and_evict(Env& env, uint64_t a, int set) {
  for (int word = 0; word < 2; ++word) env.do_store(0, a + 8 * uint64_t(word), swap_value(word));
  for (int tag = 1; tag <= kWays; ++tag) env.do_store(0, line_at(set, tag), 0x5c00000000000000ull | uint64_t(tag));
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
}

uint64_t copy_line(int k) { return line_at(kCopySet + k % 8, 1 + k / 8); }

// Every later load of A returns poison
void expect_poisoned_loads(Env& env, const char* what, uint64_t a) {
  for (int word = 0; word < 3; ++word) {
    const uint64_t addr = a + 8 * uint64_t(word);
    OpP later = env.do_load(word & 1, addr);
    EXPECT(env, later->ld_rsp.status == LD_POISON,
           "%s: load of word %d of A after the upset returned %s 0x%llx (pre-transaction 0x%llx, written 0x%llx), "
           "LD_POISON expected",
           what, word, status_name(later->ld_rsp.status), (unsigned long long)later->ld_rsp.data,
           (unsigned long long)env.serial.initial(addr), (unsigned long long)(word < 2 ? swap_value(word) : 0));
  }
}

// =============================================================================
// Committed entry swapped back
// =============================================================================
// A swap-back is asked only for a speculative entry, so the install of a
// committed line is reached by a load that the core presents behind an
// unanswered TXEND, whose lookup comes before the commit. The held copies
// keep every writeback entry, so the install, whose victim is a dirty line
// after the commit, waits until the flip is armed.
class CommittedRounds {
 public:
  CommittedRounds(Env& env, int bit) : env_(env), bit_(bit), up_(env) {}
  void run(int round, int delay);
  int reached() const { return reached_; }

 private:
  Env& env_;
  int bit_;
  UpsetWatch up_;
  char what_[160] = {0};
  int reached_ = 0;
};

void CommittedRounds::run(int round, int delay) {
  Env& env = env_;
  const int set = kSwapSet + round;
  const uint64_t a = line_at(set, 0);
  const uint64_t line = line_of(a);
  const uint64_t slow = line_at(kSlowSet + round, 0);
  const uint64_t spare = line_at(kSpareSet + round, 0);
  snprintf(what_, sizeof what_, "round %d (%s flip, load %d cycles after the slow fill)", round,
           bit_ == kBitValid ? "valid" : "exclusive", delay);
  const uint64_t start = env.cycle();

  // A in the victim buffer, every writeback entry held by a copy
  env.do_tx(0, OP_TXBEGIN);
  write_and_evict(env, a, set);
  hold_writebacks(env);
  for (int k = 0; k < kWbEntries; ++k)
    env.core.store(0, copy_line(k) + 8, 0x3c00000000000000ull | (uint64_t(round) << 8) | uint64_t(k));
  if (!env.run_until([&] { return up_.log.outstanding() == kWbEntries; }, 4000, "a full writeback buffer")) return;
  EXPECT(env, !env.ref.thread(0).doomed && up_.log.of(line, start).empty(),
         "%s: thread 0 aborted or A left in %zu writebacks before the swap-back", what_, up_.log.of(line, start).size());

  // Thread 1 reads C in a transaction
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(1, line_at(kReadSet, 0));

  // The slow store holds the TXEND back, and the load of A follows it
  env.do_tx(0, OP_TXSUSPEND);
  const int latency_min = env.home.config().latency_min;
  const int latency_max = env.home.config().latency_max;
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.core.loads_pass_txend = true;
  const uint64_t from = env.cycle();
  env.core.store(0, slow, 0x5e00000000000000ull | uint64_t(round));
  OpP end = env.core.txop(0, OP_TXEND);
  OpP load;
  up_.each_cycle = [&](uint64_t) {
    const uint64_t granted = up_.watch.granted(line_of(slow), from);
    if (load || !end->accepted || !granted) return;
    load = env.core.load(0, a);
    load->not_before = granted + uint64_t(delay);
  };
  env.wait(end, 2000);
  env.run_until([&] { return load && load->accepted; }, 400, "the load of A behind the TXEND");
  up_.each_cycle = nullptr;
  env.core.loads_pass_txend = false;
  env.home.config().latency_min = latency_min;
  env.home.config().latency_max = latency_max;
  EXPECT(env, end->tx_rsp.status == TX_OK, "%s: TXEND returned status %d cause %s, a commit expected", what_,
         end->tx_rsp.status, cause_name(end->tx_rsp.cause));
  if (Log::get().stopped() || !load) return;
  env.run(30);
  const bool answered = load->done;

  // Flip armed after the commit point, then the copies are answered
  env.apb_write(reg::kErrStatus, 1);
  Counts before;
  before.take(env);
  if (!arm(env, reg::kInjState, 1, bit_, bit_)) return;
  up_.start();
  release_writebacks(env);
  env.run_until([&] { return up_.irq_rise != 0 || Log::get().stopped(); }, kLandBound, "irq_o for INJ_DONE");
  bool fallback = false;
  if (!up_.irq_rise && !Log::get().stopped()) {
    fallback = true;
    env.do_load(1, spare);
    env.run_until([&] { return up_.irq_rise != 0; }, kLandBound, "irq_o for INJ_DONE after the load of F");
  }
  if (!up_.irq_rise) return;
  const uint64_t write = up_.write();
  env.wait(load, kOpBound);
  EXPECT(env, load->done, "%s: the load of A never answered", what_);

  // Thread 1 aborts with TXS_PARITY, idle thread 0 not at all
  env.run_until([&] { return up_.notes[1] > 0; }, kAbortBound, "thread 1's abort note");
  OpP close = env.do_tx(1, OP_TXEND);
  EXPECT(env, close->tx_rsp.status == TX_ABORTED && close->tx_rsp.depth == 0 &&
                  close->tx_rsp.cause == CAUSE_TXS_PARITY && up_.notes[1] == 1,
         "%s: thread 1 had %d abort notes and closed with status %d depth %d cause %s, one TXS_PARITY abort expected",
         what_, up_.notes[1], close->tx_rsp.status, close->tx_rsp.depth, cause_name(close->tx_rsp.cause));
  EXPECT(env, up_.notes[0] == 0, "%s: idle thread 0 had %d abort notes (%s)", what_, up_.notes[0],
         cause_name(up_.cause[0]));
  env.wait_idle(20000);
  env.run(200);
  env.wait_idle(20000);
  if (Log::get().stopped()) return;

  // The line the flip went into
  const uint32_t status = read(env, reg::kErrStatus);
  const uint64_t logged = err_addr_valid(status) ? line_of(err_addr(env)) : 0;
  Counts after;
  after.take(env);
  EXPECT(env, after.parity == before.parity + 1 && after.abort[0] == before.abort[0] &&
                  after.abort[1] == before.abort[1] + 1,
         "%s: STATE_PARITY +%u, TXS_PARITY aborts +%u and +%u, 1, 0 and 1 expected", what_,
         after.parity - before.parity, after.abort[0] - before.abort[0], after.abort[1] - before.abort[1]);
  const int fetched = up_.watch.reads(line, from) - up_.watch.reads(line, write);
  const bool swapped = logged == line && fetched == 0;
  const size_t left = up_.log.of(line, write).size();
  const WritebackLog::Entry* full = up_.log.first(REQ_WB_FULL, line, write);
  const char* outcome = "";

  if (swapped) {
    // Committed data that memory lacks, so A is taken as valid
    ++reached_;
    outcome = "swap-back install, A flushed";
    expect_state_parity_log(env, a);
    EXPECT(env, full && full->beats == 2 && full->data.poison == 0xff && left == 1,
           "%s: the flip went into the install of A swapped back after the commit (write %llu, TXEND answered %llu), "
           "and A left in %zu writebacks, the WB_FULL with poison mask 0x%02x; one WB_FULL with every word poisoned "
           "expected",
           what_, (unsigned long long)write, (unsigned long long)end->done_cycle, left, full ? full->data.poison : 0);
    EXPECT(env, env.home.memory(line).poison == 0xff, "%s: memory of A has poison mask 0x%02x, 0xff expected", what_,
           env.home.memory(line).poison);
    expect_poisoned_loads(env, what_, a);
  } else if (logged == line || logged == line_of(spare)) {
    // A clean fill, taken as invalid. A itself must show the committed data.
    outcome = logged == line ? "refetch of A after its drain" : "fill of F";
    expect_state_parity_log(env, logged << kOffsetBits);
    const size_t spare_left = up_.log.of(line_of(spare), write).size();
    EXPECT(env, (logged == line ? left : spare_left) == 0,
           "%s: the flip went into the clean fill of %s, which is taken as invalid, but the line left in %zu "
           "writebacks",
           what_, logged == line ? "A" : "F", logged == line ? left : spare_left);
    for (int word = 0; word < 2; ++word) {
      OpP later = env.do_load(1, a + 8 * uint64_t(word));
      EXPECT(env, later->ld_rsp.status == LD_OK && later->ld_rsp.data == swap_value(word),
             "%s: load of word %d of A returned %s 0x%llx, the committed 0x%llx expected", what_, word,
             status_name(later->ld_rsp.status), (unsigned long long)later->ld_rsp.data,
             (unsigned long long)swap_value(word));
    }
  } else {
    STV_FAIL(env.cycle(), "%s: ERR_STATUS 0x%08x names line 0x%llx, neither A nor F", what_, status,
             (unsigned long long)(logged << kOffsetBits));
  }
  env.wait_idle(10000);
  printf("inject_state_swap_back_committed: %s: load accepted %+lld from the TXEND answer, %s before the flip, "
         "%d reads of A before the flip, flip written %llu%s: %s\n",
         what_, (long long)(int64_t(load->first_accept) - int64_t(end->done_cycle)),
         answered ? "answered" : "waiting", fetched, (unsigned long long)write,
         fallback ? " (fallback)" : "", outcome);
}

void committed_sweep(Env& env, int bit) {
  start_injection_run(env);
  Injector inj(env);
  if (!inj.probe()) return;

  // Committed dirty lines for the copies
  for (int k = 0; k < kWbEntries; ++k) env.core.store(1, copy_line(k), 0x1c00000000000000ull | uint64_t(k));
  env.do_tx(1, OP_TXSTAT);
  env.wait_idle();

  CommittedRounds rounds(env, bit);
  int round = 0;
  for (int delay = 0; delay <= kLoadReach && !Log::get().stopped(); ++delay, ++round) rounds.run(round, delay);
  printf("inject_state_swap_back_committed: %d of %d rounds put the flip into a committed swap-back install\n",
         rounds.reached(), round);
  EXPECT(env, rounds.reached() > 0, "no round put the flip into the install of a committed swap-back");
}

// =============================================================================
// Speculative entry swapped back by its owner
// =============================================================================
void speculative_swap_back(Env& env, int bit) {
  const char* what = "speculative swap-back";
  start_injection_run(env);
  Injector inj(env);
  if (!inj.probe()) return;
  UpsetWatch up(env);
  const uint64_t a = line_at(kSwapSet, 0);
  const uint64_t line = line_of(a);

  // A in the victim buffer, both threads in a transaction
  env.do_tx(0, OP_TXBEGIN);
  write_and_evict(env, a, kSwapSet);
  EXPECT(env, !env.ref.thread(0).doomed && up.log.of(line).empty(),
         "%s: thread 0 aborted or A left in %zu writebacks before the swap-back", what, up.log.of(line).size());
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(1, line_at(kReadSet, 0));
  if (Log::get().stopped()) return;

  // The owner's tracked load moves A back
  env.apb_write(reg::kErrStatus, 1);
  Counts before;
  before.take(env);
  const uint64_t from = env.cycle();
  if (!arm(env, reg::kInjState, 1, bit, bit)) return;
  up.start();
  OpP load = env.core.load(0, a);
  if (!env.run_until([&] { return up.irq_rise != 0; }, kLandBound, "irq_o for INJ_DONE")) return;
  const uint64_t write = up.write();
  env.wait(load, kOpBound);
  const bool hit = load->done && load->done_cycle - load->first_accept <= 4;
  EXPECT(env, up.watch.reads(line, from) == 0 && !hit,
         "%s: the flip was written after %d reads of A by a load that %s, so it did not ride on a swap-back install",
         what, up.watch.reads(line, from), hit ? "hit" : "missed");

  // Both threads abort with TXS_PARITY
  for (int t = 0; t < 2; ++t) {
    env.run_until([&] { return up.notes[t] > 0; }, kAbortBound, "the abort notes");
    OpP end = env.do_tx(t, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.depth == 0 &&
                    end->tx_rsp.cause == CAUSE_TXS_PARITY && up.notes[t] == 1,
           "%s: thread %d had %d abort notes and closed with status %d depth %d cause %s, one TXS_PARITY abort "
           "expected",
           what, t, up.notes[t], end->tx_rsp.status, end->tx_rsp.depth, cause_name(end->tx_rsp.cause));
  }

  // A leaves once as a poisoned WB_FULL, so no speculative word leaves
  auto flushed = [&] {
    const WritebackLog::Entry* full = up.log.first(REQ_WB_FULL, line, from);
    return full && full->beats == 2;
  };
  env.run_until(flushed, kFlushBound, "the poisoned WB_FULL of A");
  env.wait_idle(20000);
  const WritebackLog::Entry* full = up.log.first(REQ_WB_FULL, line, from);
  const size_t writebacks = up.log.of(line, from).size();
  EXPECT(env, full && full->beats == 2 && full->data.poison == 0xff && writebacks == 1,
         "%s: A left in %zu writebacks, the WB_FULL with poison mask 0x%02x; one WB_FULL with every word poisoned "
         "expected",
         what, writebacks, full ? full->data.poison : 0);

  Counts after;
  after.take(env);
  EXPECT(env, after.parity == before.parity + 1 && after.abort[0] == before.abort[0] + 1 &&
                  after.abort[1] == before.abort[1] + 1,
         "%s: STATE_PARITY +%u, TXS_PARITY aborts +%u and +%u, 1, 1 and 1 expected", what,
         after.parity - before.parity, after.abort[0] - before.abort[0], after.abort[1] - before.abort[1]);
  expect_state_parity_log(env, a);
  env.ref.state_upset(0, line, write);
  if (Log::get().stopped()) return;
  EXPECT(env, env.home.memory(line).poison == 0xff, "%s: memory of A has poison mask 0x%02x, 0xff expected", what,
         env.home.memory(line).poison);
  expect_poisoned_loads(env, what, a);
  env.wait_idle(10000);
  printf("inject_state_swap_back_speculative: flip of bit %d written %llu, %zu writebacks of A, poison mask 0x%02x\n",
         bit, (unsigned long long)write, writebacks, env.home.memory(line).poison);
}

// =============================================================================
// Plain store around the flipped R update
// =============================================================================
constexpr uint64_t kStoreBase    = kBase + 0x200000;
constexpr int      kStoreReach   = 3;
constexpr int      kLead         = 12;  // cycles from arming to the tracked load
constexpr int      kStoreWords[] = {0, 5};

struct StoreRound {
  int index = 0;
  int offset = 0;  // store minus tracked load, as presented
  int word = 0;

  uint64_t a() const { return kStoreBase + kLineBytes * uint64_t(1 + index); }
  uint64_t value() const { return 0x5d00000000000000ull | (uint64_t(index) << 8) | uint64_t(word); }
};

class StoreRounds {
 public:
  explicit StoreRounds(Env& env) : env_(env), up_(env) {}
  void run(const StoreRound& r);
  int poisoned() const { return poisoned_; }
  int visible() const { return visible_; }

 private:
  Env& env_;
  UpsetWatch up_;
  char what_[160] = {0};
  int poisoned_ = 0;
  int visible_ = 0;
};

void StoreRounds::run(const StoreRound& r) {
  Env& env = env_;
  const uint64_t a = r.a();
  const uint64_t line = line_of(a);
  snprintf(what_, sizeof what_, "round %d (store to word %d at offset %+d)", r.index, r.word, r.offset);

  // A exclusive and clean, thread 0 in a transaction
  env.do_load(1, a + 8);
  env.wait_idle();
  env.do_tx(0, OP_TXBEGIN);
  env.apb_write(reg::kErrStatus, 1);
  Counts before;
  before.take(env);
  const uint64_t from = env.cycle();

  // Tracked load of A and thread 1's plain store
  if (!arm(env, reg::kInjState, 1, kBitExclusive, kBitExclusive)) return;
  up_.start();
  const uint64_t base = env.cycle() + kLead;
  OpP load = env.core.load(0, a, SIZE_8, 0);
  load->not_before = base;
  OpP store = env.core.store(1, a + 8 * uint64_t(r.word), r.value());
  store->not_before = uint64_t(int64_t(base) + r.offset);
  env.wait(load, kOpBound);
  env.wait(store, kOpBound);
  EXPECT(env, load->done && store->accepted, "%s: the tracked load %s and the store %s", what_,
         load->done ? "answered" : "never answered", store->accepted ? "was accepted" : "was never accepted");
  env.run_until([&] { return up_.irq_rise != 0; }, kLandBound, "irq_o for INJ_DONE");
  if (!up_.irq_rise) {
    env.apb_write(reg::kInjCtrl, 0);
    STV_FAIL(env.cycle(), "%s: neither the tracked load nor the store wrote a state word within %d cycles", what_,
             kLandBound);
    return;
  }
  const uint64_t write = up_.write();
  const int measured = int(int64_t(store->first_accept) - int64_t(load->first_accept));

  // Thread 0 aborts once, for the upset or for the store's conflict
  env.run_until([&] { return up_.notes[0] > 0; }, kAbortBound, "thread 0's abort note");
  OpP end = env.do_tx(0, OP_TXEND);
  const bool cause_ok = up_.cause[0] == CAUSE_TXS_PARITY || up_.cause[0] == CAUSE_CONFLICT_SIB;
  EXPECT(env, up_.notes[0] == 1 && cause_ok && end->tx_rsp.status == TX_ABORTED && end->tx_rsp.depth == 0,
         "%s: thread 0 had %d abort notes, the first with %s, and closed with status %d depth %d; one abort for "
         "TXS_PARITY or CONFLICT_SIB expected",
         what_, up_.notes[0], cause_name(up_.cause[0]), end->tx_rsp.status, end->tx_rsp.depth);
  EXPECT(env, up_.notes[1] == 0, "%s: idle thread 1 had %d abort notes", what_, up_.notes[1]);
  env.do_tx(1, OP_TXSTAT);
  env.wait_idle(10000);
  env.run(200);
  env.wait_idle(10000);
  if (Log::get().stopped()) return;

  // One STATE_PARITY at A
  Counts after;
  after.take(env);
  const uint32_t own = up_.cause[0] == CAUSE_TXS_PARITY ? 1 : 0;
  EXPECT(env, after.parity == before.parity + 1 && after.abort[0] == before.abort[0] + own &&
                  after.abort[1] == before.abort[1],
         "%s: STATE_PARITY +%u, TXS_PARITY aborts +%u and +%u, 1, %u and 0 expected", what_,
         after.parity - before.parity, after.abort[0] - before.abort[0], after.abort[1] - before.abort[1], own);
  expect_state_parity_log(env, a);
  env.ref.state_upset(0, line, write);

  // A leaves poisoned in one WB_FULL, or not at all
  const std::vector<const WritebackLog::Entry*> left = up_.log.of(line, from);
  const bool flushed = !left.empty();
  EXPECT(env, left.size() <= 1 && (!flushed || (left[0]->op == REQ_WB_FULL && left[0]->data.poison == 0xff)),
         "%s: A left in %zu writebacks, the first a %s with poison mask 0x%02x; at most one WB_FULL with every word "
         "poisoned expected",
         what_, left.size(), flushed ? req_name(left[0]->op) : "-", flushed ? left[0]->data.poison : 0);

  // A is taken home. The stored word holds the store's value or poison, and
  // every other word the serial image or poison.
  env.home.send_snoop_to_l1(SNP_INV, line, env.cycle());
  env.wait_idle(10000);
  const LineData& memory = env.home.memory(line);
  EXPECT(env, memory.poison == 0 || memory.poison == 0xff,
         "%s: memory of A has poison mask 0x%02x, none or every word expected", what_, memory.poison);
  for (int w = 0; w < kLineWords; ++w) {
    if ((memory.poison >> w) & 1) continue;
    const uint64_t want = w == r.word ? r.value() : env.serial.committed(a + 8 * uint64_t(w));
    EXPECT(env, memory.word[w] == want,
           "%s: memory word %d of A holds 0x%llx unpoisoned, 0x%llx expected%s (flip written in cycle %llu, store "
           "accepted %d cycles after the load)",
           what_, w, (unsigned long long)memory.word[w], (unsigned long long)want,
           w == r.word ? ", so the store was lost" : "", (unsigned long long)write, measured);
  }
  const bool poisoned = memory.poison != 0;
  const bool on_store = write <= load->first_accept;
  if (on_store)
    EXPECT(env, poisoned,
           "%s: the flip was written in cycle %llu, before the tracked load's update, so it went into the store's "
           "write of modified A, which is taken as valid, but A left with no poison",
           what_, (unsigned long long)write);
  for (int w : {0, r.word}) {
    OpP look = env.do_load(1, a + 8 * uint64_t(w));
    const uint64_t want = w == r.word ? r.value() : env.serial.committed(a);
    EXPECT(env, poisoned ? look->ld_rsp.status == LD_POISON
                         : look->ld_rsp.status == LD_OK && look->ld_rsp.data == want,
           "%s: load of word %d of A returned %s 0x%llx, %s expected", what_, w, status_name(look->ld_rsp.status),
           (unsigned long long)look->ld_rsp.data, poisoned ? "LD_POISON" : "LD_OK with the stored image");
  }
  env.wait_idle(10000);
  (poisoned ? poisoned_ : visible_)++;
  printf("inject_state_swap_back_store_race: %s: load %llu, store %+d, flip written %llu into the %s write, abort "
         "%s, %d reads of A, A %s\n",
         what_, (unsigned long long)load->first_accept, measured, (unsigned long long)write,
         on_store ? "store's" : "load's", cause_name(up_.cause[0]), up_.watch.reads(line, from),
         poisoned ? (flushed ? "flushed poisoned" : "poisoned") : "kept the store");
}

}  // namespace

// =============================================================================
// Committed entry swapped back
// =============================================================================
// Thread 0 writes A and then the other ways of A's set in a transaction, so A
// moves to the victim buffer, and sixteen clean copies of thread 0 take every
// writeback entry while the home node keeps their RSP_COMP back. Thread 1
// reads C in a transaction. Thread 0 suspends, stores to a line whose fill
// takes 40 cycles and presents its TXEND, and its load of A follows 0 to 16
// cycles after the last beat of that fill, behind the unanswered TXEND. A
// load looked up before the commit moves A back, and the install of A, whose
// victim is now a dirty line, waits for a writeback entry. The flip of the
// valid or the exclusive bit is armed after the commit point, and then the
// copies are answered.
//
// A swapped-back line holds data that memory lacks, so its state word is
// dirty and exclusive, and the flip leaves it taken as valid (section 9.2 of
// the interface specification). STATE_PARITY must be logged at A, thread 1
// must abort with TXS_PARITY, A must leave once as a WB_FULL with every word
// poisoned, and later loads return LD_POISON. A load looked up after the
// commit waits for A's drain and fetches it again, so the flip goes into a
// clean fill, which is taken as invalid and leaves nothing, and A must then
// show the committed data. A flip that finds no write is taken by the fill of
// line F. At least one round must reach the committed swap-back.
STV_TEST(inject_state_swap_back_committed_valid) { committed_sweep(env, kBitValid); }
STV_TEST(inject_state_swap_back_committed_exclusive) { committed_sweep(env, kBitExclusive); }

// =============================================================================
// Speculative entry swapped back by its owner
// =============================================================================
// Thread 0 writes A and then the other ways of A's set in a transaction, so A
// moves to the victim buffer, and thread 1 reads C in a transaction. With a
// flip of the valid bit armed, thread 0's tracked load of A moves it back.
// A written line holds data that memory lacks, so it is installed dirty and
// exclusive and the flip leaves it taken as valid. Both threads must abort with TXS_PARITY, A must leave once as a
// WB_FULL with every word poisoned, so no speculative word leaves, and later
// loads return LD_POISON (sections 6.2, 9.2 and 9.3).
STV_TEST(inject_state_swap_back_speculative_valid) { speculative_swap_back(env, kBitValid); }

// =============================================================================
// Plain store in the failing cycle
// =============================================================================
// A is exclusive and clean after a plain load of thread 1, and thread 0 is in
// a transaction. With a flip of the exclusive bit armed, thread 0's tracked
// load of A writes its R0 update, and a plain store of thread 1 to word 0 or
// word 5 of A is presented from 3 cycles before the load to 3 cycles after
// it. The flip goes into the first of the two writes. When the store's write
// comes first, A is modified and is taken as valid, so the store's data
// leaves poisoned. When the load's comes first, A is taken as invalid. A
// store that hit A before the upset and writes it in or after the failing
// cycle keeps A valid, and its data leaves with the poisoned WB_FULL, while a
// later store misses and fetches A again (section 9.2 of the interface
// specification).
//
// No store may be lost. A leaves in at most one WB_FULL, with every word
// poisoned, and once A is taken home by an SNP_INV each word of memory holds
// the stored value or the serial image, or poison, and loads of A return the
// same. Thread 0 aborts once, with TXS_PARITY or CONFLICT_SIB.
STV_TEST(inject_state_swap_back_store_race) {
  start_injection_run(env);
  Injector inj(env);
  if (!inj.probe()) return;
  StoreRounds rounds(env);
  int index = 0;
  for (int word : kStoreWords)
    for (int offset = -kStoreReach; offset <= kStoreReach && !Log::get().stopped(); ++offset, ++index) {
      StoreRound r;
      r.index = index;
      r.offset = offset;
      r.word = word;
      rounds.run(r);
    }
  printf("inject_state_swap_back_store_race: %d rounds left A poisoned, %d kept the store's data\n",
         rounds.poisoned(), rounds.visible());
}
