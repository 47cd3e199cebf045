// =============================================================================
// race_state_vote.cpp : state-word upsets swept against snoops, installs and flashes
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "copy_steps.h"
#include "inject.h"
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase       = 0x82400000ull;
constexpr int      kReach      = 8;
constexpr int      kLead       = 12;    // cycles from arming to the base cycle
constexpr uint64_t kLandBound  = 300;
constexpr uint64_t kAbortBound = 400;
constexpr uint64_t kOpBound    = 4000;
constexpr int      kSetGroup   = 42;

// =============================================================================
// State words and the vote
// =============================================================================
// Valid, dirty and exclusive as bits 2, 1 and 0
enum State : unsigned { kInvalid = 0, kShared = 4, kExclusive = 5, kModified = 7 };

constexpr int kValidPos     = 7;
constexpr int kDirtyPos     = 6;
constexpr int kExclusivePos = 5;

const char* state_name(unsigned s) {
  return s == kModified ? "M" : s == kExclusive ? "E" : s == kShared ? "S" : s == kInvalid ? "I" : "?";
}

const char* bit_name(int position) {
  return position == kValidPos ? "valid" : position == kDirtyPos ? "dirty" : "exclusive";
}

bool taken_valid(unsigned state, int position) {
  const unsigned flipped = state ^ (1u << (position - kExclusivePos));
  return ((flipped >> 2) & 1) + ((flipped >> 1) & 1) + (flipped & 1) >= 2;
}

uint32_t err_class(uint32_t status) { return (status >> 4) & 15; }
uint32_t err_unit(uint32_t status) { return (status >> 8) & 7; }
uint32_t err_set(uint32_t status) { return (status >> 24) & 0x7f; }
bool err_addr_valid(uint32_t status) { return (status >> 2) & 1; }

// =============================================================================
// Rounds
// =============================================================================
enum Event { kSnoopInv, kSnoopShared, kInstall, kCommit, kRollback, kStore };

const char* kEventName[] = {"SNP_INV", "SNP_SHARED", "install", "commit flash", "rollback flash", "second store"};

bool is_flash(Event e) { return e == kCommit || e == kRollback; }

struct Round {
  int index = 0;
  int offset = 0;
  int position = kValidPos;
  Event event = kSnoopInv;
  bool modified = false;

  uint64_t group() const { return uint64_t(index / kSetGroup + 1) * 16 * kWayStride; }
  uint64_t slot() const { return uint64_t(index % kSetGroup); }
  uint64_t a() const { return kBase + group() + kLineBytes * (1 + slot()); }
  uint64_t c() const { return kBase + group() + kLineBytes * (1 + kSetGroup + slot()); }
  uint64_t f() const { return kBase + group() + kLineBytes * (1 + 2 * kSetGroup + slot()); }
  // Way lines of A's set for the install rounds, way(8) being the new line
  uint64_t way(int i) const { return a() + kWayStride * uint64_t(i); }
  uint64_t value(int i) const { return 0x5e00000000000000ull | (uint64_t(index) << 8) | uint64_t(i); }
  // State of A when the planned load writes R0
  unsigned planned() const { return is_flash(event) || modified ? kModified : kExclusive; }
};

std::vector<uint64_t> round_lines(const Round& r) {
  std::vector<uint64_t> lines = {r.a(), r.c(), r.f()};
  if (r.event == kInstall)
    for (int i = 1; i <= kWays; ++i) lines.push_back(r.way(i));
  return lines;
}

// Counters read around one round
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
class VoteWatch {
 public:
  explicit VoteWatch(Env& env) : env_(env), watch(env), log(env, watch), chained_(env.core.on_abort) {
    auto sample = watch.each_cycle;
    watch.each_cycle = [this, sample](uint64_t cycle) {
      sample(cycle);
      this->sample(cycle);
    };
    env.core.on_abort = [this](uint64_t cycle, const AbortNote& note) {
      chained_(cycle, note);
      const int t = note.thread & 1;
      if (!notes[t]++) {
        note_cycle[t] = cycle;
        cause[t] = note.cause;
      }
    };
  }
  ~VoteWatch() { env_.core.on_abort = chained_; }

  void start() {
    irq_rise = 0;
    for (int t = 0; t < 2; ++t) {
      notes[t] = 0;
      note_cycle[t] = 0;
      cause[t] = CAUSE_NONE;
    }
    snoop_poison.clear();
  }

  uint64_t first_note() const {
    uint64_t first = 0;
    for (int t = 0; t < 2; ++t)
      if (notes[t] && (!first || note_cycle[t] < first)) first = note_cycle[t];
    return first;
  }

  // Poisoned words of the line that left in writebacks or snoop data
  uint8_t poisoned(uint64_t line, uint64_t from) const {
    uint8_t mask = 0;
    for (const WritebackLog::Entry* e : log.of(line, from)) mask |= e->data.poison;
    auto it = snoop_poison.find(line);
    if (it != snoop_poison.end()) mask |= it->second;
    return mask;
  }

  Env& env_;
  PortWatch watch;
  WritebackLog log;
  uint64_t irq_rise = 0;
  int notes[2] = {0, 0};
  uint64_t note_cycle[2] = {0, 0};
  int cause[2] = {CAUSE_NONE, CAUSE_NONE};
  std::map<uint64_t, uint8_t> snoop_poison;

 private:
  void sample(uint64_t cycle) {
    const DutInputs& in = env_.in_;
    const DutOutputs& out = env_.out_;
    if (out.irq && !irq_high_ && !irq_rise) irq_rise = cycle;
    irq_high_ = out.irq;
    if (in.snp_valid) snoop_line_[in.snp.id] = in.snp.line;
    if (out.wdat_valid && out.wdat.snoop && snoop_line_.count(out.wdat.id))
      snoop_poison[snoop_line_[out.wdat.id]] |= uint8_t((out.wdat.data.poison & 15) << (4 * out.wdat.beat));
  }

  std::function<void(uint64_t, const AbortNote&)> chained_;
  std::map<int, uint64_t> snoop_line_;
  bool irq_high_ = false;
};

// =============================================================================
// One round
// =============================================================================
class VoteRounds {
 public:
  VoteRounds(Env& env, const char* test) : env_(env), test_(test), vote_(env), hold_(env) {}

  void run(const Round& r);
  void print() const;
  int on_planned() const { return on_planned_; }

 private:
  void prepare(const Round& r);
  void meet(const Round& r);
  void close_threads(const Round& r);
  void check_vote(const Round& r, uint64_t logged, uint64_t write);
  void check_data(const Round& r, uint64_t logged);
  std::vector<unsigned> possible(const Round& r, uint64_t line, uint64_t write) const;
  void judge_eviction(const Round& r, uint64_t logged, uint64_t write);
  bool matches_image(const Round& r, const LineData& data, uint8_t skip) const;

  Env& env_;
  const char* test_;
  VoteWatch vote_;
  FillHold hold_;
  Tally tally_;
  char what_[200] = {0};
  int on_planned_ = 0;

  // This round's operations and event cycles
  OpP load_;
  OpP miss_;
  OpP end_;
  OpP store_;
  uint64_t from_ = 0;
  uint64_t base_ = 0;
  uint64_t event_ = 0;
  bool fallback_ = false;

  // Eviction of A by the install near the flip
  uint64_t filled_ = 0;
  uint64_t window_end_ = 0;
  bool near_ = false;
  const WritebackLog::Entry* clean_exit_ = nullptr;
  bool clean_drop_ = false;
};

// A is modified or exclusive clean. Thread 1 reads C in a transaction, and
// thread 0 opens one, in which the flash rounds write A first.
void VoteRounds::prepare(const Round& r) {
  Env& env = env_;
  if (r.modified)
    env.do_store(1, r.a() + 8, r.value(1));
  else
    env.do_load(1, r.a());
  if (r.event == kInstall)
    for (int i = 1; i < kWays; ++i) env.do_load(1, r.way(i));
  settle(env);

  env.do_tx(0, OP_TXBEGIN);
  if (is_flash(r.event)) {
    env.do_store(0, r.a() + 16, r.value(2));
    settle(env);
  }
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(1, r.c());
  if (r.event == kStore) env.do_tx(1, OP_TXSUSPEND);

  // The ninth line's fill waits at the home node
  miss_.reset();
  if (r.event == kInstall) {
    hold_.arm(r.way(kWays));
    miss_ = env.core.load(0, r.way(kWays), SIZE_8, 1);
    hold_.wait_held();
  }
}

// A tracked load of A at the base cycle writes R0 or R1, and the event
// comes `offset` cycles after it
void VoteRounds::meet(const Round& r) {
  Env& env = env_;
  base_ = env.cycle() + kLead;
  const uint64_t at = uint64_t(int64_t(base_) + r.offset);
  end_.reset();
  store_.reset();
  event_ = 0;

  // Thread 0 presents TXEND only after its loads have answered, so a flash
  // that comes first meets thread 1's tracked load of A instead
  const int flash_op = r.event == kCommit ? OP_TXEND : OP_TXABORT;
  const bool sibling = is_flash(r.event) && r.offset < 0;
  load_ = env.core.load(sibling ? 1 : 0, r.a(), SIZE_8, 0);
  load_->not_before = base_;
  if (is_flash(r.event)) {
    end_ = env.core.txop(0, flash_op, false, uint8_t(r.index));
    end_->not_before = at;
  }
  if (r.event == kSnoopInv || r.event == kSnoopShared)
    env.home.send_snoop_to_l1(r.event == kSnoopInv ? SNP_INV : SNP_SHARED, line_of(r.a()), at);
  if (r.event == kStore) {
    store_ = env.core.store(1, r.a() + 24, r.value(3));
    store_->not_before = at;
  }
  if (r.event == kInstall) {
    while (env.cycle() < at && !Log::get().stopped()) env.tick();
    event_ = env.cycle();
    hold_.release();
  }

  env.wait(load_, kOpBound);
  if (end_) env.wait(end_, kOpBound);
  if (store_) env.wait(store_, kOpBound);
  if (miss_) env.wait(miss_, kOpBound);

  if (r.event == kSnoopInv || r.event == kSnoopShared) {
    for (int i = 0; i < 200 && !vote_.watch.snoop(line_of(r.a())).sent; ++i) env.tick();
    event_ = vote_.watch.snoop(line_of(r.a())).sent;
  }
  if (end_) event_ = end_->first_accept;
  if (store_) event_ = store_->first_accept;
}

// Each thread still in its transaction must see the TXS_PARITY abort and
// is then closed
void VoteRounds::close_threads(const Round& r) {
  Env& env = env_;
  env.run_until([&] { return vote_.notes[1] > 0; }, kAbortBound, "thread 1's abort note");
  OpP close = env.do_tx(1, OP_TXEND);
  EXPECT(env, close->tx_rsp.status == TX_ABORTED && close->tx_rsp.depth == 0 &&
                  close->tx_rsp.cause == CAUSE_TXS_PARITY && vote_.notes[1] == 1 && vote_.cause[1] == CAUSE_TXS_PARITY,
         "%s: thread 1 had %d abort notes (%s) and closed with status %d depth %d cause %s, one TXS_PARITY abort "
         "expected",
         what_, vote_.notes[1], cause_name(vote_.cause[1]), close->tx_rsp.status, close->tx_rsp.depth,
         cause_name(close->tx_rsp.cause));

  if (env.ref.thread(0).depth > 0) {
    env.run_until([&] { return vote_.notes[0] > 0; }, kAbortBound, "thread 0's abort note");
    OpP end = env.do_tx(0, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.depth == 0,
           "%s: thread 0 closed with status %d depth %d after its abort", what_, end->tx_rsp.status,
           end->tx_rsp.depth);
  }

  // A thread 0 that committed had no note. Otherwise it aborted once, for
  // the upset or for a conflict or TXABORT that came first.
  const bool committed = r.event == kCommit && end_ && end_->tx_rsp.status == TX_OK;
  bool cause_ok = vote_.cause[0] == CAUSE_TXS_PARITY;
  if (r.event == kSnoopInv) cause_ok |= vote_.cause[0] == CAUSE_CONFLICT_EXT;
  if (r.event == kStore) cause_ok |= vote_.cause[0] == CAUSE_CONFLICT_SIB;
  if (r.event == kRollback) cause_ok |= vote_.cause[0] == CAUSE_EXPLICIT;
  if (is_flash(r.event) && r.offset < 0) cause_ok |= vote_.cause[0] == CAUSE_CONFLICT_SIB;
  if (committed)
    EXPECT(env, vote_.notes[0] == 0, "%s: thread 0 committed and then had %d abort notes (%s)", what_,
           vote_.notes[0], cause_name(vote_.cause[0]));
  else
    EXPECT(env, vote_.notes[0] == 1 && cause_ok, "%s: thread 0 had %d abort notes, the first with %s", what_,
           vote_.notes[0], cause_name(vote_.cause[0]));
  if (r.event == kCommit && end_ && end_->tx_rsp.status != TX_OK)
    EXPECT(env, end_->tx_rsp.depth == 0 && (end_->tx_rsp.cause == CAUSE_TXS_PARITY ||
                                             (r.offset < 0 && end_->tx_rsp.cause == CAUSE_CONFLICT_SIB)),
           "%s: TXEND returned ABORTED at depth %d with %s, TXS_PARITY at depth 0 expected", what_,
           end_->tx_rsp.depth, cause_name(end_->tx_rsp.cause));
}

// The states the flipped write can have written into the logged line's word
std::vector<unsigned> VoteRounds::possible(const Round& r, uint64_t line, uint64_t write) const {
  if (line == line_of(r.a())) {
    if (write < event_ || !event_) return {r.planned()};
    switch (r.event) {
      case kSnoopInv:
        return {r.planned(), kInvalid, kExclusive, kShared};
      case kSnoopShared:
        return {r.planned(), kShared, kExclusive};
      case kInstall:
        return {r.planned(), kExclusive, kShared};
      case kStore:
        return {r.planned(), kModified};
      default:
        return {kModified, kExclusive, kShared};
    }
  }
  if (r.event == kInstall && line == line_of(r.way(kWays))) return {kExclusive, kShared};
  if (line == line_of(r.f())) return {kExclusive, kShared};
  return {};
}

bool VoteRounds::matches_image(const Round& r, const LineData& data, uint8_t skip) const {
  for (int w = 0; w < kLineWords; ++w)
    if (!((skip >> w) & 1) && data.word[w] != env_.serial.committed(r.a() + 8 * uint64_t(w))) return false;
  return true;
}

// An install whose victim answer came before the word failed evicts A as
// that answer showed it. The answer is not seen at the ports. It follows the
// cycle after the fill's last RDAT beat, and the write cycle is inferred to
// within one cycle, so the exception holds from that beat to the first of
// A's writeback, a read of A and the answer of the ninth line's load. A read
// of A ends it because a later flip is on the refetched copy.
void VoteRounds::judge_eviction(const Round& r, uint64_t logged, uint64_t write) {
  near_ = false;
  clean_exit_ = nullptr;
  clean_drop_ = false;
  filled_ = 0;
  window_end_ = 0;
  if (r.event != kInstall) return;

  const uint64_t a = line_of(r.a());
  const PortWatch& watch = vote_.watch;
  filled_ = watch.granted(line_of(r.way(kWays)), from_);
  std::vector<uint64_t> ends;
  const std::vector<const WritebackLog::Entry*> sent = vote_.log.of(a, from_);
  if (!sent.empty()) ends.push_back(sent.front()->sent);
  for (int op : {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE})
    if (uint64_t c = watch.first(op, a, from_)) ends.push_back(c);
  if (miss_ && miss_->done) ends.push_back(miss_->done_cycle);
  window_end_ = ends.empty() ? 0 : *std::min_element(ends.begin(), ends.end());
  near_ = logged == a && filled_ && window_end_ && write >= filled_ && write <= window_end_;
  if (!near_) return;

  const uint8_t left = vote_.poisoned(a, from_) | env_.home.memory(a).poison;
  if (r.modified && sent.size() == 1 && sent.front()->op == REQ_WB_FULL && sent.front()->beats == 2 &&
      sent.front()->data.poison == 0 && matches_image(r, sent.front()->data, 0))
    clean_exit_ = sent.front();
  clean_drop_ = !r.modified && sent.empty() && left == 0;
}

// A word taken as valid must leave poisoned, and one taken as invalid must
// not leave at all. Only the logged line may leave poisoned, and every
// writeback of it after the abort note carries poison in every word.
void VoteRounds::check_vote(const Round& r, uint64_t logged, uint64_t write) {
  Env& env = env_;
  const std::vector<unsigned> states = logged ? possible(r, logged, write) : std::vector<unsigned>();
  int valid = 0;
  std::string names;
  for (unsigned s : states) {
    valid += taken_valid(s, r.position);
    names += std::string(names.empty() ? "" : ", ") + state_name(s);
  }

  for (uint64_t addr : round_lines(r)) {
    const uint64_t line = line_of(addr);
    const uint8_t left = vote_.poisoned(line, from_);
    const uint8_t held = env.home.memory(line).poison;
    if (logged && line != logged) {
      EXPECT(env, left == 0 && held == 0,
             "%s: line 0x%llx, not the logged line 0x%llx, left with poison mask 0x%02x and memory holds 0x%02x", what_,
             (unsigned long long)addr, (unsigned long long)(logged << kOffsetBits), left, held);
      continue;
    }
    if (!logged) continue;
    const bool seen_valid = left != 0 || held != 0;
    const bool evicted_as_answered = line == line_of(r.a()) && (clean_exit_ || clean_drop_);
    if (!states.empty() && valid == int(states.size()))
      EXPECT(env, left == 0xff || evicted_as_answered,
             "%s: the %s flip was written in cycle %llu into 0x%llx while it was %s, which the vote takes as valid, "
             "but the line left with poison mask 0x%02x (memory 0x%02x), every word poisoned expected",
             what_, bit_name(r.position), (unsigned long long)write, (unsigned long long)addr, names.c_str(), left,
             held);
    if (!states.empty() && valid == 0) {
      int sent = 0;
      for (const WritebackLog::Entry* e : vote_.log.of(line, write)) sent += e->sent >= write;
      EXPECT(env, !seen_valid && sent == 0,
             "%s: the %s flip was written in cycle %llu into 0x%llx while it was %s, which the vote takes as "
             "invalid, but %d writebacks left after it and the line left with poison mask 0x%02x (memory 0x%02x)",
             what_, bit_name(r.position), (unsigned long long)write, (unsigned long long)addr, names.c_str(), sent,
             left, held);
    }
    const uint64_t note = vote_.first_note();
    for (const WritebackLog::Entry* e : vote_.log.of(line, note ? note : ~uint64_t(0)))
      EXPECT(env, e->beats < 2 || e->data.poison == 0xff || e == clean_exit_,
             "%s: %s of 0x%llx sent in cycle %llu, after the TXS_PARITY note in cycle %llu, carried poison mask "
             "0x%02x, every word poisoned expected",
             what_, req_name(e->op), (unsigned long long)addr, (unsigned long long)e->sent,
             (unsigned long long)note, e->data.poison);
  }

  // Unpoisoned words of A that leave hold the serial image
  if (r.event == kInstall)
    for (const WritebackLog::Entry* e : vote_.log.of(line_of(r.a()), from_))
      EXPECT(env, e->beats < 2 || matches_image(r, e->data, e->data.poison),
             "%s: %s of A sent in cycle %llu carried unpoisoned words that differ from the serial image (poison "
             "mask 0x%02x)",
             what_, req_name(e->op), (unsigned long long)e->sent, e->data.poison);
}

// Every line is taken home, and each word that is not poisoned there must
// hold the serial image. Loads of A then return that image or LD_POISON for
// a poisoned word.
void VoteRounds::check_data(const Round& r, uint64_t logged) {
  Env& env = env_;
  const std::vector<uint64_t> lines = round_lines(r);
  env.wait_idle(10000);
  for (uint64_t a : lines) env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
  env.wait_idle(10000);

  // A modified A leaves with its data, by a writeback or by the final snoop
  if (r.event == kInstall && r.modified) {
    int carried = vote_.watch.snoop(line_of(r.a())).beats == 2;
    for (const WritebackLog::Entry* e : vote_.log.of(line_of(r.a()), from_)) carried += e->beats == 2;
    EXPECT(env, carried > 0,
           "%s: A was modified, but no writeback and no snoop answer carried its data, so the dirty line was "
           "dropped (logged line 0x%llx)",
           what_, (unsigned long long)(logged << kOffsetBits));
  }

  for (uint64_t addr : lines) {
    const LineData& held = env.home.memory(line_of(addr));
    const int words = addr == r.a() ? kLineWords : 1;
    for (int w = 0; w < words; ++w) {
      if ((held.poison >> w) & 1) continue;
      const uint64_t want = env.serial.committed(addr + 8 * uint64_t(w));
      EXPECT(env, held.word[w] == want,
             "%s: memory word %d of 0x%llx holds 0x%llx unpoisoned, the serial image 0x%llx (logged line 0x%llx)",
             what_, w, (unsigned long long)addr, (unsigned long long)held.word[w], (unsigned long long)want,
             (unsigned long long)(logged << kOffsetBits));
    }
  }
  for (int w = 0; w < 4; ++w) {
    OpP look = env.do_load(1, r.a() + 8 * uint64_t(w));
    const bool poisoned = (env.home.memory(line_of(r.a())).poison >> w) & 1;
    EXPECT(env, look->ld_rsp.status == (poisoned ? LD_POISON : LD_OK),
           "%s: load of word %d of A returned %s, memory poison mask 0x%02x", what_, w,
           status_name(look->ld_rsp.status), env.home.memory(line_of(r.a())).poison);
  }
  env.wait_idle(10000);
}

void VoteRounds::run(const Round& r) {
  Env& env = env_;
  snprintf(what_, sizeof what_, "round %d (%s flip, A %s, %s at offset %d)", r.index, bit_name(r.position),
           r.modified ? "modified" : "exclusive clean", kEventName[r.event], r.offset);
  prepare(r);
  if (Log::get().stopped()) return;

  env.apb_write(reg::kErrStatus, 1);
  Counts before;
  before.take(env);
  from_ = env.cycle();
  if (!arm(env, reg::kInjState, 1, r.position, r.position)) return;
  vote_.start();
  meet(r);
  if (Log::get().stopped()) return;

  // A flip that found no write of the round goes into the fill of F
  fallback_ = false;
  for (uint64_t i = 0; i < kLandBound && !vote_.irq_rise; ++i) env.tick();
  if (!vote_.irq_rise) {
    fallback_ = true;
    env.do_load(1, r.f());
    if (!env.run_until([&] { return vote_.irq_rise != 0; }, kLandBound, "irq_o for INJ_DONE")) return;
  }
  EXPECT(env, !(read(env, reg::kInjCtrl) & reg::kInjArm), "%s: INJ_CTRL.ARM still set after INJ_DONE", what_);
  const uint64_t write = vote_.irq_rise - 3;

  close_threads(r);
  env.wait_idle(10000);
  env.run(200);
  env.wait_idle(10000);
  if (Log::get().stopped()) return;

  // The logged line, and what its upset requires of the transactions. The
  // log waits for the line's tag read, so it is read once the round is idle.
  const uint32_t status = read(env, reg::kErrStatus);
  const uint64_t logged = err_addr_valid(status) ? line_of(err_addr(env)) : 0;
  if (logged) {
    env.ref.state_upset(0, logged, write);
    env.ref.state_upset(1, logged, write);
  }

  Counts after;
  after.take(env);
  const int own = vote_.notes[0] && vote_.cause[0] == CAUSE_TXS_PARITY ? 1 : 0;
  EXPECT(env, after.parity == before.parity + 1 && after.abort[0] == before.abort[0] + uint32_t(own) &&
                  after.abort[1] == before.abort[1] + 1,
         "%s: STATE_PARITY +%u, TXS_PARITY aborts +%u and +%u, 1, %d and 1 expected", what_,
         after.parity - before.parity, after.abort[0] - before.abort[0], after.abort[1] - before.abort[1], own);

  // One STATE_PARITY event of TXS, naming a line of the round when it has an
  // address
  const uint32_t overflow = read(env, reg::kErrOverflow);
  bool ours = false;
  for (uint64_t addr : round_lines(r)) ours |= logged == line_of(addr);
  EXPECT(env, (status & 1) && err_class(status) == uint32_t(reg::kStateParity) && err_unit(status) == 3 &&
                  overflow == 0 && (!logged || (ours && err_set(status) == uint32_t(set_of_line(logged)))),
         "%s: ERR_STATUS 0x%08x ERR_ADDR 0x%llx ERR_OVERFLOW %u, one STATE_PARITY of TXS at a line of the round "
         "expected",
         what_, status, (unsigned long long)(logged << kOffsetBits), overflow);
  const bool planned = logged == line_of(r.a()) && write < event_;
  if (planned) ++on_planned_;
  if (write < event_ && !fallback_ && logged)
    EXPECT(env, logged == line_of(r.a()),
           "%s: the flip was written in cycle %llu, before the event in cycle %llu, but logged at 0x%llx, not A",
           what_, (unsigned long long)write, (unsigned long long)event_, (unsigned long long)(logged << kOffsetBits));

  judge_eviction(r, logged, write);
  check_vote(r, logged, write);
  const uint8_t left = logged ? vote_.poisoned(logged, from_) | env.home.memory(logged).poison : 0;

  char outcome[120];
  const char* where = !logged                      ? "no address"
                      : logged == line_of(r.a())   ? (planned ? "A before the event" : "A after the event")
                      : logged == line_of(r.f())   ? "F"
                                                   : "the new line";
  const char* taken = clean_exit_    ? "left unpoisoned"
                      : clean_drop_ ? "dropped clean"
                      : left        ? "taken valid"
                                    : "taken invalid";
  snprintf(outcome, sizeof outcome, "%s%s, %s%s", fallback_ ? "fallback, " : "", where, taken,
           near_ ? " near the fill" : "");
  const long measured = long(event_) - long(load_->first_accept);
  tally_.add(int(measured), outcome);
  printf("%s: %s: load %llu, event %llu, filled %llu, write %llu, notes %llu %s and %llu %s: %s\n", test_, what_,
         (unsigned long long)load_->first_accept, (unsigned long long)event_, (unsigned long long)filled_,
         (unsigned long long)write,
         (unsigned long long)vote_.note_cycle[0], cause_name(vote_.cause[0]), (unsigned long long)vote_.note_cycle[1],
         cause_name(vote_.cause[1]), outcome);

  check_data(r, logged);
}

void VoteRounds::print() const { tally_.print(test_); }

void series(Env& env, const char* test, Event event) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  env.apb_write(reg::kCtrl, 0);
  env.apb_write(reg::kIrqEnable, reg::kIrqInjDone);
  env.home.config().beat_swap = 0.0;
  VoteRounds rounds(env, test);
  int index = 0;
  for (bool modified : {true, false})
    for (int position : {kValidPos, kDirtyPos, kExclusivePos})
      for (int offset = -kReach; offset <= kReach && !Log::get().stopped(); ++offset, ++index) {
        Round r;
        r.index = index;
        r.offset = offset;
        r.position = position;
        r.event = event;
        r.modified = modified;
        rounds.run(r);
      }
  if (Log::get().stopped()) return;
  rounds.print();
  EXPECT(env, rounds.on_planned() > 0, "%s: no round wrote the flip into A before the event", test);
}

}  // namespace

// =============================================================================
// Upset of A met by a snoop, an eviction, a flash or a store
// =============================================================================
// A is modified or exclusive clean, thread 1 reads C inside a transaction and
// thread 0 opens one. With a STATE flip of the valid, dirty or exclusive bit
// armed, thread 0's tracked load of A writes R0 at the base cycle, and the
// event is placed from 8 cycles before it to 8 after: an SNP_INV or
// SNP_SHARED of A, the fill of a ninth line of A's set that evicts A as the
// least recently used way, the TXEND or TXABORT of thread 0 after it has
// written A, or a plain store of thread 1 to A. The core holds thread 0's
// TXEND and TXABORT until its loads have answered, so a flash placed before
// the base cycle meets thread 1's tracked load of A instead. A flip that
// finds no write of the round is taken by the fill of line F.
//
// The flipped write is taken to be three cycles before irq_o rises for
// INJ_DONE, and its line is the one logged. What the line held then follows
// from the event's timing: A's planned state when the write came before the
// event, and every state the event can leave otherwise. A word taken as
// valid by every such state must leave with every word poisoned, one taken
// as invalid by every such state must leave nothing. Only the logged line
// may leave poisoned, and STATE_PARITY must be counted and logged once with
// one TXS_PARITY abort of each thread still in its transaction (section 9.2
// of the interface specification). An install whose victim answer came before
// the flip evicts A as the answer showed it, so from the fill's last RDAT beat
// until A leaves, a modified A may instead leave as one unpoisoned WB_FULL of
// the serial image and a clean A may be dropped. At the end every line is
// taken home and each unpoisoned word must hold the serial image.
STV_TEST(race_state_vote_snoop_inv) { series(env, "race_state_vote_snoop_inv", kSnoopInv); }
STV_TEST(race_state_vote_snoop_shared) { series(env, "race_state_vote_snoop_shared", kSnoopShared); }
STV_TEST(race_state_vote_install) { series(env, "race_state_vote_install", kInstall); }
STV_TEST(race_state_vote_commit) { series(env, "race_state_vote_commit", kCommit); }
STV_TEST(race_state_vote_rollback) { series(env, "race_state_vote_rollback", kRollback); }
STV_TEST(race_state_vote_store) { series(env, "race_state_vote_store", kStore); }
