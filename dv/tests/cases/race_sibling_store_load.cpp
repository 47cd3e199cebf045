// =============================================================================
// race_sibling_store_load.cpp : sibling store swept against a load of its line
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "order_steps.h"
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase      = 0x84800000ull;
constexpr uint64_t kParkBase  = 0x84c00800ull;   // 32 sets away from the row's line
constexpr int      kFirst     = -3;
constexpr int      kLast      = 4;
constexpr uint64_t kLead      = 8;
constexpr uint64_t kRowBound  = 4000;
constexpr int      kStoreWord = 2;
constexpr int      kOtherWord = 6;

// The parked store's grant is placed this many cycles ahead of the queued
// store, so that the queued store is performed inside the swept window.
// From about 14 cycles the parked store has already run again and the
// queued one enters at acceptance.
constexpr int      kEarlyFill = 11;

enum Entry { kAtAcceptance, kQueued, kQueuedFilled, kSnooped };
const char* const kEntryName[] = {"store entering at acceptance", "store queued behind a parked store",
                                  "store behind a parked store whose fill came earlier",
                                  "store entering with an SNP_SHARED of the line"};

// Order of the load and the store, as far as the ports fix it
enum Order { kLoadFirst, kStoreFirst, kFree };
const char* const kOrderName[] = {"load first", "store first", "free"};

struct Row {
  int index = 0;
  int offset = 0;   // load acceptance minus store acceptance
  Entry entry = kAtAcceptance;
  bool store_tracked = false;
  bool load_tracked = false;
  int port = 0;
  bool same_word = true;
  int loader = 0;

  int storer() const { return 1 - loader; }
  uint64_t line() const { return kBase + kLineBytes * uint64_t(index); }
  uint64_t store_addr() const { return line() + 8 * kStoreWord; }
  uint64_t load_addr() const { return line() + 8 * (same_word ? kStoreWord : kOtherWord); }
  uint64_t park_line() const { return kParkBase + kLineBytes * uint64_t(index); }
  uint64_t value(int k) const { return 0x5a00000000000000ull | uint64_t(index) << 16 | uint64_t(k); }
};

void run_to(Env& env, uint64_t cycle) {
  while (env.cycle() < cycle && !Log::get().stopped()) env.tick();
}

// =============================================================================
// Rows
// =============================================================================
class SiblingRows {
 public:
  SiblingRows(Env& env, const char* test)
      : env_(env), test_(test), watch_(env), fill_(env), checks_(env, &problems_) {
    watch_.each_cycle = [this](uint64_t cycle) { notes_.sample(env_, cycle); };
  }

  void calibrate();
  void run(const Row& r);
  void finish();

 private:
  void prepare(const Row& r);
  bool launch(const Row& r);
  void close(const Row& r);
  Order order_of(const Row& r) const;
  Order inferred(const Row& r) const;
  void check(const Row& r, Order order);

  Env& env_;
  const char* test_;
  PortWatch watch_;
  FillHold fill_;
  Tally tally_;
  uint64_t snoop_lag_ = 0;
  int rows_ = 0;
  std::vector<std::string> failed_;

  // This row
  std::string what_;
  std::vector<std::string> problems_;
  RoundChecks checks_;
  OpP store_;
  OpP load_;
  OpP parked_;
  OpP end_[kThreads];
  AbortNotes notes_;
  uint64_t old_load_ = 0;
  uint64_t old_store_ = 0;
  uint64_t from_ = 0;
  uint64_t grant_ = 0;
  int snoop_answer_ = -1;
  uint64_t snoop_word_ = 0;
};

// The cycles from a snoop's release at the home node to its SNP on the port
void SiblingRows::calibrate() {
  snoop_lag_ = snoop_lag(env_, watch_, kBase + 15 * kWayStride);
  EXPECT(env_, snoop_lag_ < kLead, "a snoop reaches the L1 %llu cycles after its release", (unsigned long long)snoop_lag_);
}

void SiblingRows::prepare(const Row& r) {
  Env& env = env_;
  store_.reset();
  load_.reset();
  parked_.reset();
  end_[0].reset();
  end_[1].reset();
  problems_.clear();
  grant_ = 0;
  snoop_answer_ = -1;

  // The line modified in the L1, both words holding known values
  env.do_store(r.loader, r.line() + 8 * kStoreWord, r.value(1));
  env.do_store(r.loader, r.line() + 8 * kOtherWord, r.value(2));
  settle(env);
  old_store_ = env.serial.committed(r.store_addr());
  old_load_ = env.serial.committed(r.load_addr());

  if (r.load_tracked) env.do_tx(r.loader, OP_TXBEGIN);
  if (r.store_tracked) env.do_tx(r.storer(), OP_TXBEGIN);
  env.wait_idle();

  // The earlier store misses and parks while its fill waits at the home node
  if (r.entry == kQueued || r.entry == kQueuedFilled) {
    fill_.arm(r.park_line());
    parked_ = env.core.store(r.storer(), r.park_line() + 8, r.value(3));
    fill_.wait_held();
    env.run(4);
  }
  notes_.clear();
}

bool SiblingRows::launch(const Row& r) {
  Env& env = env_;
  from_ = env.cycle();
  const uint64_t lead = kLead + (r.entry == kQueuedFilled ? uint64_t(kEarlyFill) : 0);
  const uint64_t store_at = env.cycle() + lead + uint64_t(std::max(0, -r.offset));
  const uint64_t load_at = uint64_t(int64_t(store_at) + r.offset);

  store_ = env.core.store(r.storer(), r.store_addr(), r.value(4));
  store_->not_before = store_at;
  load_ = env.core.load(r.loader, r.load_addr(), SIZE_8, r.port);
  load_->not_before = load_at;
  if (r.entry == kSnooped) env.home.send_snoop_to_l1(SNP_SHARED, line_of(r.line()), store_at - snoop_lag_);

  // The parked store's last fill beat arrives in the cycle after the store,
  // or a few cycles ahead of it
  if (r.entry == kQueued || r.entry == kQueuedFilled) {
    run_to(env, r.entry == kQueued ? store_at : store_at - kEarlyFill - 1);
    fill_.release();
  }

  env.run_until(
      [&] {
        if (r.entry == kSnooped) {
          const PortWatch::Snoop& s = watch_.snoop(line_of(r.line()));
          if (s.answered < from_ || (s.answer == SRSP_ACK_DATA && s.beats < 2)) return false;
        }
        if (parked_ && !watch_.granted(line_of(r.park_line()), from_)) return false;
        return load_->done && store_->accepted;
      },
      kRowBound, "the load and the store of the row");
  if (Log::get().stopped()) return false;

  if (parked_) grant_ = watch_.granted(line_of(r.park_line()), from_);
  if (r.entry == kSnooped) {
    const PortWatch::Snoop& s = watch_.snoop(line_of(r.line()));
    snoop_answer_ = s.answer;
    snoop_word_ = s.data.word[kStoreWord];
    checks_.expect(s.sent == store_at,
                   "the SNP_SHARED reached the L1 %lld cycles after the store's planned acceptance",
                   (long long)(int64_t(s.sent) - int64_t(store_at)));
  }

  const bool placed = store_->accept_cycle == store_at && load_->first_accept == load_at;
  checks_.expect(placed, "the store was accepted %lld and the load %lld cycles after the planned store cycle",
                 (long long)(int64_t(store_->accept_cycle) - int64_t(store_at)),
                 (long long)(int64_t(load_->first_accept) - int64_t(store_at)));
  checks_.expect(store_->tracked == r.store_tracked && load_->tracked == r.load_tracked,
                 "the store was %s and the load %s at acceptance", store_->tracked ? "tracked" : "untracked",
                 load_->tracked ? "tracked" : "untracked");
  return placed;
}

// Every store of the sibling is performed before the transactions end, so a
// conflict that the store raises meets an open transaction
void SiblingRows::close(const Row& r) {
  Env& env = env_;
  env.do_tx(r.storer(), OP_TXSTAT);
  if (r.load_tracked) end_[r.loader] = env.do_tx(r.loader, OP_TXEND);
  if (r.store_tracked) end_[r.storer()] = env.do_tx(r.storer(), OP_TXEND);
  settle(env);
}

Order SiblingRows::order_of(const Row& r) const {
  const int64_t offset = int64_t(load_->first_accept) - int64_t(store_->accept_cycle);
  switch (r.entry) {
    case kAtAcceptance:
      return offset <= 0 ? kLoadFirst : kStoreFirst;

    // The queued store is performed after the parked one, which needs its
    // line installed, so a load accepted up to the grant is ordered first
    case kQueued:
      return grant_ && load_->first_accept <= grant_ ? kLoadFirst : kFree;

    case kQueuedFilled:
    case kSnooped:
      return offset <= 0 ? kLoadFirst : kFree;
  }
  return kFree;
}

// The order that the outcome shows, for a row whose order the ports leave open
Order SiblingRows::inferred(const Row& r) const {
  if (r.store_tracked) return notes_.cycle[r.storer()] ? kStoreFirst : kLoadFirst;
  if (r.load_tracked) return notes_.cycle[r.loader] ? kLoadFirst : kStoreFirst;
  if (r.same_word && load_->ld_rsp.status == LD_OK)
    return load_->ld_rsp.data == r.value(4) ? kStoreFirst : kLoadFirst;
  return kLoadFirst;
}

void SiblingRows::check(const Row& r, Order order) {
  const bool store_first = order == kStoreFirst;
  const bool storer_aborts = store_first && r.store_tracked;
  const bool loader_aborts = !store_first && r.load_tracked;
  const uint64_t new_value = r.value(4);

  // Load value
  const OpP& load = load_;
  const bool sees_store = store_first && !r.store_tracked && r.same_word;
  const uint64_t want = sees_store ? new_value : old_load_;
  const uint64_t loader_note = notes_.cycle[r.loader];
  if (load->ld_rsp.status == LD_ABORTED)
    checks_.expect(loader_aborts && loader_note && loader_note <= load->done_cycle,
                   "the load returned LD_ABORTED in %+lld, but the %s order aborts no load",
                   (long long)(int64_t(load->done_cycle) - int64_t(store_->accept_cycle)), kOrderName[order]);
  else
    checks_.load(load, "the load", want);

  // The load replays only when it aborts the store's thread, or on a snoop interlock
  if (storer_aborts)
    checks_.expect(load->replays > 0, "the load aborted thread %d without an LD_REPLAY", r.storer());
  else if (r.entry != kSnooped)
    checks_.expect(load->replays == 0, "the load was replayed %d times", load->replays);

  // Abort notes
  for (int t = 0; t < kThreads; ++t) {
    const bool must = t == r.loader ? loader_aborts : storer_aborts;
    if (must)
      checks_.conflict_note(notes_, t, thread_name(t));
    else
      checks_.no_note(notes_, t, thread_name(t));
  }

  // Transaction outcomes
  for (int t = 0; t < kThreads; ++t) {
    if (!end_[t]) continue;
    const bool must = t == r.loader ? loader_aborts : storer_aborts;
    if (must)
      checks_.conflict_end_at(end_[t], "TXEND of " + thread_name(t), r.line());
    else
      checks_.commit(end_[t], "TXEND of " + thread_name(t));
  }

  // Snoop data
  if (r.entry == kSnooped)
    checks_.expect(snoop_answer_ == SRSP_ACK_DATA && (snoop_word_ == old_store_ || snoop_word_ == new_value),
                   "the SNP_SHARED was answered %d with 0x%llx for the stored word", snoop_answer_,
                   (unsigned long long)snoop_word_);

  // Memory image
  std::vector<uint64_t> lines = {r.line()};
  if (parked_) lines.push_back(r.park_line());
  memory_matches(env_, lines, kLineWords, what_.c_str());
  const uint64_t stored = env_.home.memory(line_of(r.line())).word[kStoreWord];
  const uint64_t image = storer_aborts ? old_store_ : new_value;
  checks_.expect(stored == image, "memory holds 0x%llx for the stored word, 0x%llx expected",
                 (unsigned long long)stored, (unsigned long long)image);
}

void SiblingRows::run(const Row& r) {
  Env& env = env_;
  char text[240];
  snprintf(text, sizeof text, "row %d (offset %+d, %s, %s store of thread %d, %s load of thread %d on port %d, %s)",
           r.index, r.offset, kEntryName[r.entry], r.store_tracked ? "tracked" : "untracked", r.storer(),
           r.load_tracked ? "tracked" : "untracked", r.loader, r.port, r.same_word ? "same word" : "other word");
  what_ = text;

  prepare(r);
  if (Log::get().stopped()) return;
  const bool placed = launch(r);
  if (Log::get().stopped()) return;
  close(r);
  if (Log::get().stopped()) return;

  ++rows_;
  Order order = order_of(r);
  const bool free = order == kFree;
  if (free) order = inferred(r);
  if (placed) check(r, order);
  tally_.add(r.offset, std::string(kEntryName[r.entry]) + ", " + (free ? "free, " : "") + kOrderName[order]);
  if (env.opt.verbose)
    printf("%s: %s: %s%s, load %s 0x%llx after %d replays, grant in %+lld\n", test_, what_.c_str(),
           free ? "free, " : "", kOrderName[order], status_name(load_->ld_rsp.status),
           (unsigned long long)load_->ld_rsp.data, load_->replays,
           (long long)(int64_t(grant_) - int64_t(store_->accept_cycle)));

  if (problems_.empty()) return;
  for (const std::string& p : problems_) printf("%s: %s: %s\n", test_, what_.c_str(), p.c_str());
  failed_.push_back(what_ + ": " + problems_.front());
}

void SiblingRows::finish() {
  if (Log::get().stopped()) return;
  tally_.print(test_);
  printf("%s: %zu of %d rows failed\n", test_, failed_.size(), rows_);
  if (!failed_.empty())
    STV_FAIL(env_.cycle(), "%s: %zu of %d rows failed, the first %s", test_, failed_.size(), rows_,
             failed_.front().c_str());
}

}  // namespace

// =============================================================================
// Test
// =============================================================================
// A full store of one thread and a load of the other thread to one modified
// line, accepted from 3 cycles before to 4 cycles after the store. With both
// store queues empty the store enters the store pipe in its acceptance cycle
// and is ordered by acceptance, the load first in a shared cycle. A store
// queued behind an earlier store of its thread, parked on the held miss of
// another line, is ordered after every load accepted up to that miss's
// grant. When the grant comes earlier, so that the queued store is performed
// inside the window, a load accepted after the store may be ordered either
// way. Each outcome must follow its order: the load's value, the CONFLICT_SIB
// abort of the thread whose line the other access met, no abort of the
// requester, the TXEND of each transaction and the memory image. One row per
// offset adds an SNP_SHARED of the line that reaches the L1 in the store's
// cycle. The failing rows are listed, and the test fails once at the end.
STV_TEST(race_sibling_store_load) {
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  env.home.config().beat_swap = 0.0;
  SiblingRows rows(env, "race_sibling_store_load");
  rows.calibrate();

  int index = 0;
  auto sweep = [&](Row r) {
    for (int offset = kFirst; offset <= kLast && !Log::get().stopped(); ++offset) {
      r.index = index++;
      r.offset = offset;
      rows.run(r);
    }
  };

  for (Entry entry : {kAtAcceptance, kQueued, kQueuedFilled})
    for (bool store_tracked : {false, true})
      for (bool load_tracked : {false, true})
        for (int port = 0; port < 2; ++port)
          for (bool same_word : {true, false}) {
            Row r;
            r.entry = entry;
            r.store_tracked = store_tracked;
            r.load_tracked = load_tracked;
            r.port = port;
            r.same_word = same_word;
            r.loader = int(env.rng.below(2));
            sweep(r);
          }

  Row snooped;
  snooped.entry = kSnooped;
  snooped.load_tracked = true;
  snooped.loader = int(env.rng.below(2));
  sweep(snooped);
  rows.finish();
}
