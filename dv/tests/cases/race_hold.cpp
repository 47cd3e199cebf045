// =============================================================================
// race_hold.cpp : events swept around a load's correction hold
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase        = 0x83800000ull;
constexpr int      kFirst       = -4;
constexpr int      kLast        = 8;
constexpr uint64_t kLead        = 10;
constexpr uint64_t kRoundBound  = 4000;
constexpr int      kErrorWord   = 0;
constexpr int      kOtherWord   = 5;
constexpr int      kWrittenWord = 6;    // the sibling transaction's own word of A
constexpr int      kHitLatency  = 8;    // longer answers are taken as misses
constexpr int      kFlip        = 5;
constexpr int      kUeFlip0     = 14;
constexpr int      kUeFlip1     = 41;

// =============================================================================
// Events
// =============================================================================
enum Event {
  kLoadSamePort,
  kLoadOtherPort,
  kStoreOwn,
  kStoreSibling,
  kSnoopInv,
  kSnoopShared,
  kCommit,
  kAbort,
  kFill,
  kSecondCorrection,
  kUeClean,
};

const char* const kEventName[] = {
    "load on the same port", "load on the other port", "store of the same thread", "store of the sibling",
    "SNP_INV",               "SNP_SHARED",             "sibling TXEND",            "sibling TXABORT",
    "fill into the set",     "second correcting load", "load of an uncorrectable clean word",
};

struct Round {
  int index = 0;
  int offset = 0;
  Event event = kLoadSamePort;
  bool tracked = false;
  bool clean = false;       // A clean, its error planted by the install
  bool same_word = false;   // event on the word in error, or on another word or line
  bool sibling = false;     // event load of the other thread
  bool written = false;     // the sibling transaction has also written A
  bool evict = false;       // A is the least recently used way when the fill installs

  int port() const { return index & 1; }
  int other_port() const { return 1 - port(); }
  uint64_t group() const { return uint64_t(index / kSets) * 16 * kWayStride; }
  uint64_t a() const { return kBase + group() + kLineBytes * uint64_t(index % kSets); }
  // Other lines of A's set
  uint64_t way(int k) const { return a() + kWayStride * uint64_t(k); }
  uint64_t b() const { return way(9); }
  uint64_t c() const { return way(10); }
  uint64_t f() const { return way(11); }
  uint64_t error_addr() const { return a() + 8 * kErrorWord; }
  uint64_t value(int k) const { return 0x4800000000000000ull | (uint64_t(index) << 16) | uint64_t(k); }
};

// One load or store of the round, with what the checks need to know of it
struct Access {
  OpP op;
  const char* role = "";
  bool error_word = false;   // a word that holds a planted error during the round
  bool may_hold = false;     // a load that meets the error unless an earlier access removed it
  bool store = false;
  bool tracked = false;
  uint64_t addr = 0;
  uint64_t value = 0;
  uint64_t before = 0;       // the word's serial image before the round
};

void fence(Env& env) {
  for (int t = 0; t < kThreads; ++t) {
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();
}

// A dirty word holding `value` with one flipped data bit
bool plant_dirty(Env& env, uint64_t addr, uint64_t value) {
  env.do_store(0, addr, value ^ 0xffff);
  fence(env);
  if (!arm(env, reg::kInjData, 1, kFlip, kFlip)) return false;
  env.do_store(0, addr, value);
  if (!injected(env)) return false;
  fence(env);
  return !Log::get().stopped();
}

// Word 0 of a clean exclusive line takes the flips of its install
bool plant_clean(Env& env, uint64_t line_addr, int flip, int pos0, int pos1) {
  env.wait_idle();
  if (!arm(env, reg::kInjData, flip, pos0, pos1)) return false;
  env.do_load(1, line_addr + 8);
  if (!injected(env)) return false;
  env.wait_idle();
  return !Log::get().stopped();
}

void run_to(Env& env, uint64_t cycle) {
  while (env.cycle() < cycle && !Log::get().stopped()) env.tick();
}

long latency(const OpP& op) { return long(op->done_cycle) - long(op->accept_cycle); }

// =============================================================================
// Rounds
// =============================================================================
class HoldRounds {
 public:
  HoldRounds(Env& env, const char* test) : env_(env), test_(test), watch_(env), fill_(env) {}

  void calibrate();
  void run(const Round& r);
  void finish();

 private:
  void prepare(const Round& r);
  void launch(const Round& r);
  void close(const Round& r);
  void check_values(const Round& r);
  void check_timing();
  void check_after(const Round& r);
  uint64_t expected(const Access& load) const;

  OpP load(int thread, uint64_t addr, uint64_t at, int port, const char* role, bool error_word,
           bool may_hold = true);
  OpP store(int thread, uint64_t addr, uint64_t value, uint64_t at, const char* role, bool tracked);

  Env& env_;
  const char* test_;
  PortWatch watch_;
  FillHold fill_;
  Tally tally_;
  char what_[200] = {0};
  uint64_t snoop_lag_ = 0;
  int rounds_ = 0;
  int held_ = 0;

  // This round
  std::vector<Access> accesses_;
  OpP main_;
  OpP closer_;
  OpP fill_load_;
  uint64_t start_ = 0;
  uint64_t from_ = 0;
  uint64_t event_ = 0;
  uint32_t ue_before_ = 0;
  bool in_tx_[kThreads] = {false, false};
};

OpP HoldRounds::load(int thread, uint64_t addr, uint64_t at, int port, const char* role, bool error_word,
                     bool may_hold) {
  Access x;
  x.op = env_.core.load(thread, addr, SIZE_8, port);
  x.op->not_before = at;
  x.role = role;
  x.error_word = error_word;
  x.may_hold = error_word && may_hold;
  x.addr = addr;
  x.before = env_.serial.committed(word_addr(addr));
  accesses_.push_back(x);
  return x.op;
}

OpP HoldRounds::store(int thread, uint64_t addr, uint64_t value, uint64_t at, const char* role, bool tracked) {
  Access x;
  x.op = env_.core.store(thread, addr, value);
  x.op->not_before = at;
  x.role = role;
  x.store = true;
  x.tracked = tracked;
  x.addr = addr;
  x.value = value;
  accesses_.push_back(x);
  return x.op;
}

// The cycles from a snoop's release at the home node to its SNP on the port
void HoldRounds::calibrate() {
  snoop_lag_ = snoop_lag(env_, watch_, kBase + 15 * kWayStride);
  printf("%s: a snoop reaches the L1 %llu cycles after its release\n", test_, (unsigned long long)snoop_lag_);
}

void HoldRounds::prepare(const Round& r) {
  Env& env = env_;
  accesses_.clear();
  main_.reset();
  closer_.reset();
  fill_load_.reset();
  in_tx_[0] = in_tx_[1] = false;

  // A with its correctable word, and the lines of the event
  if (r.clean) {
    if (!plant_clean(env, r.a(), 1, kFlip, kFlip)) return;
  } else {
    env.do_load(1, r.a() + 8);
    if (!plant_dirty(env, r.error_addr(), r.value(0))) return;
  }
  if (r.event == kSecondCorrection && !plant_dirty(env, r.c() + 8 * (r.same_word ? kErrorWord : kOtherWord), r.value(1)))
    return;
  if (r.event == kUeClean && !plant_clean(env, r.b(), 3, kUeFlip0, kUeFlip1)) return;
  if (r.event == kFill && r.evict)
    for (int k = 1; k < kWays; ++k) env.do_load(1, r.way(k));
  settle(env);
  ue_before_ = read(env, reg::cnt_err(reg::kDataUe));

  // Transactions of the round
  if (r.tracked) {
    env.do_tx(0, OP_TXBEGIN);
    env.do_tx(1, OP_TXBEGIN);
    in_tx_[0] = in_tx_[1] = true;
  }
  if (r.event == kCommit || r.event == kAbort) {
    if (!in_tx_[1]) env.do_tx(1, OP_TXBEGIN);
    in_tx_[1] = true;
    env.do_load(1, r.a() + 8 * 7);
    if (r.written) env.do_store(1, r.a() + 8 * kWrittenWord, r.value(2));
  }

  env.wait_idle();

  // The fill of F waits at the home node
  if (r.event == kFill) {
    fill_.arm(r.f());
    fill_load_ = env.core.load(1, r.f() + 8 * kErrorWord, SIZE_8, r.other_port());
    fill_.wait_held();
  }
}

// Thread 0 reads the word in error at start_ on its port, and the event
// follows at start_ + offset. Loads of one thread are pushed in the order of
// their cycles to keep program order.
void HoldRounds::launch(const Round& r) {
  Env& env = env_;
  const int p = r.port();
  start_ = env.cycle() + kLead + uint64_t(std::max(0, -r.offset));
  event_ = uint64_t(int64_t(start_) + r.offset);
  from_ = env.cycle();
  const uint64_t at = event_;
  auto probe_port = [&](uint64_t cycle) { return cycle == start_ ? 1 - p : p; };
  auto main_load = [&] { main_ = load(0, r.error_addr(), start_, p, "correcting load", true); };

  switch (r.event) {
    case kLoadSamePort:
    case kLoadOtherPort: {
      const int port = r.event == kLoadSamePort ? probe_port(at) : 1 - p;
      const uint64_t addr = r.same_word ? r.error_addr() : r.a() + 8 * kOtherWord;
      const int thread = r.sibling ? 1 : 0;
      if (thread == 0 && r.offset < 0) {
        load(0, addr, at, port, "second load", r.same_word);
        main_load();
      } else {
        main_load();
        load(thread, addr, at, port, "second load", r.same_word);
      }
      break;
    }

    // The store is flanked by loads of thread 0 to its word, one in its own
    // cycle on the held port and two in the next, one on each port. A load
    // that would meet the correcting load's port and cycle takes the other.
    case kStoreOwn:
    case kStoreSibling: {
      const uint64_t addr = r.same_word ? r.error_addr() : r.a() + 8 * kOtherWord;
      const int thread = r.event == kStoreOwn ? 0 : 1;
      auto pair = [&] {
        load(0, addr, at, probe_port(at), "load in the store's cycle", r.same_word, false);
        if (thread == 0) store(0, addr, r.value(3), at, "store", r.tracked);
      };
      auto next = [&] {
        load(0, addr, at + 1, probe_port(at + 1), "load in the next cycle", r.same_word, false);
        if (at + 1 != start_) load(0, addr, at + 1, 1 - p, "load in the next cycle", r.same_word, false);
      };
      if (r.offset < -1) {
        pair();
        next();
        main_load();
      } else if (r.offset == -1) {
        pair();
        main_load();
        next();
      } else {
        main_load();
        pair();
        next();
      }
      if (thread == 1) store(1, addr, r.value(3), at, "store", r.tracked);
      break;
    }

    case kSnoopInv:
    case kSnoopShared:
      main_load();
      env.home.send_snoop_to_l1(r.event == kSnoopInv ? SNP_INV : SNP_SHARED, line_of(r.a()), at - snoop_lag_);
      break;

    case kCommit:
    case kAbort:
      main_load();
      closer_ = env.core.txop(1, r.event == kCommit ? OP_TXEND : OP_TXABORT, false, uint8_t(r.index));
      closer_->not_before = at;
      in_tx_[1] = false;
      break;

    // The last beat arrives at the offset
    case kFill:
      main_load();
      run_to(env, at - 1);
      fill_.release();
      break;

    case kSecondCorrection:
      main_load();
      load(1, r.c() + 8 * (r.same_word ? kErrorWord : kOtherWord), at, 1 - p, "second correcting load", true);
      break;

    case kUeClean:
      main_load();
      load(1, r.b(), at, r.same_word ? probe_port(at) : 1 - p, "load of the uncorrectable word", false);
      break;
  }

  env.run_until(
      [&] {
        for (const Access& x : accesses_)
          if (!x.op->done) return false;
        if ((r.event == kSnoopInv || r.event == kSnoopShared) && watch_.snoop(line_of(r.a())).answered < from_)
          return false;
        return (!closer_ || closer_->done) && (!fill_load_ || fill_load_->done);
      },
      kRoundBound, "the accesses of the round");

  // Measured event cycle
  if (r.event == kSnoopInv || r.event == kSnoopShared) event_ = watch_.snoop(line_of(r.a())).sent;
  if (r.event == kFill) event_ = watch_.granted(line_of(r.f()), from_);
  if (closer_ && closer_->accepted) event_ = closer_->accept_cycle;
  for (const Access& x : accesses_)
    if (x.op != main_ && x.op->accepted) {
      event_ = x.op->first_accept;
      if (x.store) break;
    }
}

void HoldRounds::close(const Round& r) {
  Env& env = env_;
  if (closer_) {
    env.wait(closer_);
    const TxRsp& rsp = closer_->tx_rsp;
    // Thread 0's load of A, a line of the written set, may abort thread 1 first
    const bool cause_ok = rsp.cause == CAUSE_EXPLICIT || (r.written && rsp.cause == CAUSE_CONFLICT_SIB);
    if (r.event == kAbort)
      EXPECT(env, rsp.status == TX_ABORTED && cause_ok && rsp.depth == 0,
             "%s: TXABORT returned status %d depth %d cause %s, ABORTED with EXPLICIT expected", what_, rsp.status,
             rsp.depth, cause_name(rsp.cause));
    if (r.event == kCommit && !r.written)
      EXPECT(env, rsp.status == TX_OK, "%s: TXEND of the reading transaction returned status %d cause %s", what_,
             rsp.status, cause_name(rsp.cause));
  }
  for (int t = 0; t < kThreads; ++t) {
    if (!in_tx_[t]) continue;
    OpP end = env.do_tx(t, OP_TXEND);
    const bool read_only = r.event == kLoadSamePort || r.event == kLoadOtherPort || r.event == kUeClean ||
                           r.event == kSecondCorrection || (r.event == kFill && !r.evict);
    EXPECT(env, !read_only || end->tx_rsp.status == TX_OK,
           "%s: TXEND of thread %d returned status %d cause %s, but both transactions only read", what_, t,
           end->tx_rsp.status, cause_name(end->tx_rsp.cause));
  }
  settle(env);
}

// The word a load must return by the ordering rules of the load port
uint64_t HoldRounds::expected(const Access& load) const {
  uint64_t value = load.before;
  uint64_t seen = 0;
  for (const Access& s : accesses_) {
    if (!s.store || !s.op->accepted || word_addr(s.addr) != word_addr(load.addr)) continue;
    if (s.op->accept_cycle >= load.op->accept_cycle || s.op->accept_cycle < seen) continue;
    // A tracked sibling store seen by a load aborts its own transaction, so
    // the load then returns the committed word
    if (s.op->thread != load.op->thread && s.tracked) continue;
    value = s.value;
    seen = s.op->accept_cycle;
  }
  return value;
}

void HoldRounds::check_values(const Round& r) {
  Env& env = env_;
  for (const Access& x : accesses_) {
    if (x.store || !x.op->done || x.op->ld_rsp.status != LD_OK) continue;
    const uint64_t want = expected(x);
    EXPECT(env, x.op->ld_rsp.data == want,
           "%s: the %s of thread %d to 0x%llx (port %d, accepted %lld cycles after the correcting load) returned "
           "0x%llx, 0x%llx expected",
           what_, x.role, x.op->thread, (unsigned long long)x.addr, x.op->issue_port,
           (long long)(int64_t(x.op->accept_cycle) - int64_t(main_->first_accept)),
           (unsigned long long)x.op->ld_rsp.data, (unsigned long long)want);
  }
  if (r.event == kUeClean) {
    const uint32_t ue = read(env, reg::cnt_err(reg::kDataUe)) - ue_before_;
    EXPECT(env, ue == 1, "%s: CNT_ERR_DATA_UE rose by %u, 1 expected", what_, ue);
  }
}

// Hold cycles come from the loads answered after their planted errors,
// leaving out the loads behind a store to the word. A load of a word without
// error then needs three advances of its pipe.
void HoldRounds::check_timing() {
  Env& env = env_;
  std::vector<uint64_t> holds[2];
  for (const Access& x : accesses_) {
    const OpP& op = x.op;
    if (x.store || !x.may_hold || op->replays || !op->done || op->ld_rsp.status != LD_OK) continue;
    if (latency(op) == 4 || latency(op) == 5) holds[op->issue_port].push_back(op->done_cycle - 1);
  }

  for (const Access& x : accesses_) {
    const OpP& op = x.op;
    if (x.store || !op->accepted || op->issue_port < 0) continue;
    const std::vector<uint64_t>& hold = holds[op->issue_port];
    EXPECT(env, std::find(hold.begin(), hold.end(), op->first_accept) == hold.end(),
           "%s: the %s of thread %d was accepted on port %d in cycle %llu, in which that pipe held", what_, x.role,
           op->thread, op->issue_port, (unsigned long long)op->first_accept);
    if (x.error_word || op->replays || !op->done || op->ld_rsp.status != LD_OK || latency(op) > kHitLatency) continue;
    uint64_t answer = op->accept_cycle;
    for (int advances = 0; advances < 3;)
      if (std::find(hold.begin(), hold.end(), ++answer) == hold.end()) ++advances;
    const long want = long(answer - op->accept_cycle);
    EXPECT(env, latency(op) == want,
           "%s: the %s of thread %d, a hit accepted on port %d %lld cycles after the correcting load, was answered "
           "after %ld cycles, %ld expected",
           what_, x.role, op->thread, op->issue_port,
           (long long)(int64_t(op->accept_cycle) - int64_t(main_->first_accept)), latency(op), want);
  }
}

// The corrected word has reached its bank and memory follows the image. A
// load answered LD_ABORTED carries no data, so a word whose loads were all
// aborted is not required to have been corrected.
void HoldRounds::check_after(const Round& r) {
  Env& env = env_;
  std::vector<uint64_t> addrs = {r.error_addr()};
  if (r.event == kSecondCorrection) addrs.push_back(r.c() + 8 * (r.same_word ? kErrorWord : kOtherWord));
  if (r.event == kFill) addrs.push_back(r.f() + 8 * kErrorWord);
  for (uint64_t addr : addrs) {
    bool corrected = !(addr == r.error_addr() || r.event == kSecondCorrection);
    for (const Access& x : accesses_)
      corrected |= !x.store && x.error_word && word_addr(x.addr) == word_addr(addr) && x.op->done &&
                   x.op->ld_rsp.status == LD_OK;
    OpP again = env.do_load(1, addr, SIZE_8, 0);
    const uint64_t want = env.serial.committed(word_addr(addr));
    EXPECT(env, again->ld_rsp.status == LD_OK && again->ld_rsp.data == want,
           "%s: a later load of 0x%llx returned %s 0x%llx, the serial image 0x%llx", what_, (unsigned long long)addr,
           status_name(again->ld_rsp.status), (unsigned long long)again->ld_rsp.data, (unsigned long long)want);
    EXPECT(env, !corrected || again->replays || latency(again) != 4,
           "%s: a later load of 0x%llx still found its error, so the corrected word was never written back", what_,
           (unsigned long long)addr);
  }

  std::vector<uint64_t> lines = {r.a()};
  if (r.event == kSecondCorrection) lines.push_back(r.c());
  if (r.event == kUeClean) lines.push_back(r.b());
  if (r.event == kFill) lines.push_back(r.f());
  memory_matches(env, lines, kLineWords, what_);
}

void HoldRounds::run(const Round& r) {
  Env& env = env_;
  snprintf(what_, sizeof what_, "round %d (%s%s%s%s%s at offset %d, A %s, %s, port %d)", r.index,
           kEventName[r.event], r.same_word ? ", same word" : "", r.sibling ? ", sibling thread" : "",
           r.written ? ", A written" : "", r.evict ? ", A least recently used" : "", r.offset,
           r.clean ? "clean" : "dirty", r.tracked ? "tracked" : "untracked", r.port());
  prepare(r);
  if (Log::get().stopped()) return;
  launch(r);
  if (Log::get().stopped() || !main_->done) return;

  ++rounds_;
  const bool held =
      main_->replays == 0 && main_->ld_rsp.status == LD_OK && (latency(main_) == 4 || latency(main_) == 5);
  held_ += held;
  const long measured = long(event_) - long(main_->first_accept);
  std::string outcome = held                             ? "held"
                        : main_->ld_rsp.status != LD_OK   ? status_name(main_->ld_rsp.status)
                        : main_->replays                  ? "replayed"
                        : latency(main_) > kHitLatency    ? "missed"
                                                          : "not held";
  if (r.evict && watch_.written(line_of(r.a()), from_)) outcome += ", A written back";
  tally_.add(int(measured), outcome);
  if (env.opt.verbose)
    printf("%s: %s: event at %+ld, correcting load %s after %ld cycles\n", test_, what_, measured,
           status_name(main_->ld_rsp.status), latency(main_));

  check_values(r);
  check_timing();
  close(r);
  check_after(r);
}

void HoldRounds::finish() {
  if (Log::get().stopped()) return;
  tally_.print(test_);
  printf("%s: %d of %d correcting loads held their pipe\n", test_, held_, rounds_);
  EXPECT(env_, held_ * 2 >= rounds_, "%s: only %d of %d correcting loads held their pipe", test_, held_, rounds_);
}

// =============================================================================
// Series
// =============================================================================
struct Variant {
  bool clean = false;
  bool same_word = false;
  bool sibling = false;
  bool written = false;
  bool evict = false;
};

void series(Env& env, const char* test, Event event, const std::vector<Variant>& variants) {
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  env.home.config().beat_swap = 0.0;
  HoldRounds rounds(env, test);
  rounds.calibrate();
  int index = 0;
  for (bool tracked : {false, true})
    for (const Variant& v : variants)
      for (int offset = kFirst; offset <= kLast && !Log::get().stopped(); ++offset, ++index) {
        Round r;
        r.index = index;
        r.offset = offset;
        r.event = event;
        r.tracked = tracked;
        r.clean = v.clean;
        r.same_word = v.same_word;
        r.sibling = v.sibling;
        r.written = v.written;
        r.evict = v.evict;
        rounds.run(r);
      }
  rounds.finish();
}

// Word, thread and line state choices of each event
std::vector<Variant> words_and_threads() {
  std::vector<Variant> list;
  for (bool same : {true, false})
    for (bool sibling : {false, true}) list.push_back({false, same, sibling, false, false});
  return list;
}

std::vector<Variant> words_and_states() {
  std::vector<Variant> list;
  for (bool same : {true, false})
    for (bool clean : {false, true}) list.push_back({clean, same, false, false, false});
  return list;
}

}  // namespace

// Thread 0 reads a word with a single-bit error (section 9.2) on one load
// port, so the load returns in T+4 and its pipe holds in T+3 (section 4.2).
// A second event is placed at every offset from 4 cycles before the load to 8
// after it, with both threads outside or inside transactions. Every OK load
// must return the word its ordering gives: the loads of thread 0 see its own
// stores accepted in earlier cycles, and an untracked sibling store accepted
// in an earlier cycle, and never a store accepted in their own cycle. A hit
// of a word without error must answer after exactly three advances of its
// pipe, and no load is accepted in a hold cycle. Afterwards a word that a
// load returned corrected loads without a correction, and memory holds the
// serial image.
STV_TEST(race_hold_load_same_port) { series(env, "race_hold_load_same_port", kLoadSamePort, words_and_threads()); }
STV_TEST(race_hold_load_other_port) { series(env, "race_hold_load_other_port", kLoadOtherPort, words_and_threads()); }

// A store to the word in error or to another word of A, with loads of
// thread 0 to the stored word in the store's cycle and in the next
STV_TEST(race_hold_store_own) { series(env, "race_hold_store_own", kStoreOwn, words_and_states()); }
STV_TEST(race_hold_store_sibling) { series(env, "race_hold_store_sibling", kStoreSibling, words_and_states()); }

// A home-node snoop of A
STV_TEST(race_hold_snoop_inv) {
  series(env, "race_hold_snoop_inv", kSnoopInv, {{false, false, false, false, false}, {true, false, false, false, false}});
}
STV_TEST(race_hold_snoop_shared) {
  series(env, "race_hold_snoop_shared", kSnoopShared,
         {{false, false, false, false, false}, {true, false, false, false, false}});
}

// The commit or abort of thread 1's transaction, which has read A, and in
// the written variant has also stored to another word of A
STV_TEST(race_hold_commit) {
  series(env, "race_hold_commit", kCommit, {{true, false, false, false, false}, {true, false, false, true, false}});
}
STV_TEST(race_hold_abort) {
  series(env, "race_hold_abort", kAbort, {{true, false, false, false, false}, {true, false, false, true, false}});
}

// The held fill of line F of A's set, released at the offset. In the evict
// variant the set is full with A least recently used.
STV_TEST(race_hold_fill) {
  series(env, "race_hold_fill", kFill,
         {{false, false, false, false, false},
          {true, false, false, false, false},
          {false, false, false, false, true},
          {true, false, false, false, true}});
}

// A second word with a single-bit error, in line C of A's set, read by
// thread 1 on the other port, in the same bank as A's word or in another
STV_TEST(race_hold_second_correction) {
  series(env, "race_hold_second_correction", kSecondCorrection,
         {{false, true, false, false, false}, {false, false, false, false, false}});
}

// Thread 1 reads word 0 of a clean line B of A's set, which holds an
// uncorrectable error, so B is invalidated and fetched again. The load is on
// the other port, or on the held port in the same-word variant.
STV_TEST(race_hold_ue_clean) {
  series(env, "race_hold_ue_clean", kUeClean,
         {{false, false, false, false, false}, {false, true, false, false, false}, {true, false, false, false, false}});
}
