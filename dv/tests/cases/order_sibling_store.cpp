// =============================================================================
// order_sibling_store.cpp : loads after a sibling store that enters at once
// =============================================================================
#include <cstdio>
#include <string>
#include <vector>

#include "order_steps.h"
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80340000ull;
constexpr uint64_t kRoundStride = 0x140;
constexpr int kWord = 4;
constexpr int kOtherWord = 6;
constexpr uint64_t kOldValue = 0x96ecad121e020000ull;
constexpr uint64_t kNewValue = 0xd25ec1e8b57b0000ull;
constexpr uint64_t kOtherValue = 0x3c5a0f0f61a50000ull;
constexpr uint64_t kParkedValue = 0x7e7e4242a5a50000ull;
constexpr uint64_t kWait = 3000;

// How the store reaches the pipe
enum Entry {
  kAtAcceptance,     // no store waits, so it enters in its acceptance cycle
  kHeldPastClose,    // behind a parked miss of its thread until the loader has closed
  kHeldPastPerform,  // behind a parked miss released once the load has answered
  kReleasedAtClose,  // the same, with the loader's TXEND presented at the release
};
const char* const kEntryName[] = {"enters at acceptance", "queued past the loader's close",
                                  "queued until after the load", "queued, released at the loader's TXEND"};

struct Case {
  int entry = kAtAcceptance;
  int gap = 1;
  int port = 0;
  bool other_word = false;
  int loader = 0;
  bool load_tracked = false;
  bool store_tracked = false;
};

std::string describe(const Case& c) {
  char text[240];
  snprintf(text, sizeof text, "store of thread %d %s, %s; %s load of thread %d on port %d in T+%d, %s word",
           1 - c.loader, c.store_tracked ? "tracked" : "untracked", kEntryName[c.entry],
           c.load_tracked ? "tracked" : "untracked", c.loader, c.port, c.gap, c.other_word ? "other" : "same");
  return text;
}

// =============================================================================
// One round
// =============================================================================
class Rounds {
 public:
  Rounds(Env& env, const char* name) : env_(env), log_(env, name) {}

  void run(const std::vector<Case>& cases) {
    for (const Case& c : cases) {
      if (Log::get().stopped()) break;
      log_.begin(describe(c));
      one(c);
      log_.end();
    }
    log_.summary();
  }

 private:
  void begin(int thread) {
    OpP op = env_.do_tx(thread, OP_TXBEGIN);
    log_.expect(op->tx_rsp.status == TX_OK && op->tx_rsp.depth == 1,
                "TXBEGIN of thread %d returned status %d depth %d", thread, op->tx_rsp.status, op->tx_rsp.depth);
  }

  // The TXEND of a transaction that no conflict may abort
  void expect_commit(int thread) {
    OpP end = env_.do_tx(thread, OP_TXEND);
    log_.expect(!notes_.cycle[thread] && end->tx_rsp.status == TX_OK,
                "thread %d ended with status %d cause %s (note in T+%lld), a commit expected", thread,
                end->tx_rsp.status, cause_name(end->tx_rsp.cause),
                notes_.cycle[thread] ? (long long)(notes_.cycle[thread] - start_) : -1ll);
  }

  void expect_conflict(int thread, uint64_t line_addr) {
    OpP end = env_.do_tx(thread, OP_TXEND);
    log_.conflict_note(notes_, thread, thread_name(thread));
    log_.conflict_end_at(end, "TXEND of " + thread_name(thread), line_addr);
  }

  void one(const Case& c) {
    const int round = log_.round();
    const uint64_t line_addr = kBase + kRoundStride * uint64_t(round);
    const uint64_t word = line_addr + 8 * kWord;
    const uint64_t other = line_addr + 8 * kOtherWord;
    const uint64_t cold = line_addr + kLineBytes;
    const uint64_t tag = uint64_t(round) << 4;
    const uint64_t old_value = kOldValue | tag | 0x7e;
    const uint64_t new_value = kNewValue | tag | 0x0a;
    const uint64_t other_value = kOtherValue | tag | 0x33;
    const int loader = c.loader;
    const int writer = 1 - c.loader;
    const uint64_t loaded = c.other_word ? other : word;
    const bool queued = c.entry != kAtAcceptance;

    // Line modified, both store queues empty
    env_.do_store(0, word, old_value);
    env_.do_store(0, other, other_value);
    fence(env_);
    if (Log::get().stopped()) return;
    if (c.load_tracked) begin(loader);
    if (c.store_tracked) begin(writer);

    // The store of the row waits behind a parked miss of its thread
    FillHold hold(env_);
    if (queued) {
      hold.arm(cold);
      env_.core.store(writer, cold, kParkedValue | tag);
      if (!hold.wait_held()) return;
      env_.run(4);
    }

    // Store in T, load in T+gap
    notes_.clear();
    env_.per_cycle = [&](uint64_t cycle) { notes_.sample(env_, cycle); };
    start_ = env_.cycle() + 2;
    OpP store = env_.core.store(writer, word, new_value);
    store->not_before = start_;
    OpP load = env_.core.load(loader, loaded, SIZE_8, c.port);
    load->not_before = start_ + uint64_t(c.gap);
    env_.run_until([&] { return load->done && store->accepted; }, kWait, "the load and the store");
    const bool placed = store->first_accept == start_ && load->first_accept == start_ + uint64_t(c.gap);
    log_.expect(placed, "the store was accepted in T+%lld and the load in T+%lld",
                (long long)(store->first_accept - start_), (long long)(load->first_accept - start_));
    if (!placed || Log::get().stopped()) {
      hold.release();
      return abandon();
    }

    // The load and the loader's transaction
    const uint64_t before = c.other_word ? other_value : old_value;
    const uint64_t after = c.other_word ? other_value : new_value;
    if (c.entry == kAtAcceptance && c.store_tracked) {
      // Ordered behind the store, the load meets its W and aborts the writer
      env_.run(12);
      log_.expect(load->replays > 0, "the load returned %s at once, LD_REPLAY for the abort it requested expected",
                  status_name(load->ld_rsp.status));
      log_.load(load, "the load", before);
      if (c.load_tracked) expect_commit(loader);
      expect_conflict(writer, line_addr);
    } else if (c.entry == kAtAcceptance) {
      env_.run(12);
      log_.expect(load->replays == 0 && load->ld_rsp.status == LD_OK && load->ld_rsp.data == after,
                  "the load returned %s 0x%llx after %d replays, LD_OK 0x%llx expected",
                  status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data, load->replays,
                  (unsigned long long)after);
      if (c.load_tracked) expect_commit(loader);
      for (int t = 0; t < 2; ++t) log_.no_note(notes_, t, thread_name(t));
      if (c.store_tracked) expect_commit(writer);
    } else {
      // The store cannot have been performed yet, so the load is ordered first
      log_.load(load, "the load", before);
      close_queued(c, hold, line_addr);
    }
    finish();
    if (Log::get().stopped()) return;

    // Later loads and memory show exactly the stores that stood
    fence(env_);
    const bool stood = !(c.entry == kAtAcceptance && c.store_tracked);
    const uint64_t final_value = stood ? new_value : old_value;
    OpP later = env_.do_load(loader, word);
    log_.load(later, "a later load of the word", final_value);
    const uint64_t memory = memory_word(env_, word);
    log_.expect(memory == final_value, "memory holds 0x%llx for the word, 0x%llx expected",
                (unsigned long long)memory, (unsigned long long)final_value);
    log_.trace();
  }

  // The writer's stores are performed only after the release. A store
  // performed while the loader's transaction holds the line in its read set
  // aborts that transaction, and one performed after the close changes nothing.
  void close_queued(const Case& c, FillHold& hold, uint64_t line_addr) {
    const int loader = c.loader;
    const int writer = 1 - c.loader;
    switch (c.entry) {
      case kHeldPastClose:
        env_.run(20);
        if (c.load_tracked) expect_commit(loader);
        hold.release();
        if (c.store_tracked) expect_commit(writer);
        break;
      case kHeldPastPerform: {
        hold.release();
        OpP stat = env_.do_tx(writer, OP_TXSTAT);
        log_.expect(stat->done, "the writer's TXSTAT was never answered");
        env_.run(12);
        if (c.load_tracked) expect_conflict(loader, line_addr);
        if (c.store_tracked) expect_commit(writer);
        break;
      }
      case kReleasedAtClose: {
        // The store is performed while the commit takes effect, and the
        // specification leaves their order free. Either the transaction
        // commits, or it aborts with CONFLICT_SIB and the store stands.
        hold.release();
        OpP end = env_.do_tx(loader, OP_TXEND);
        const bool committed = end->tx_rsp.status == TX_OK && !notes_.cycle[loader];
        const bool conflict = end->tx_rsp.status == TX_ABORTED && notes_.cause[loader] == CAUSE_CONFLICT_SIB &&
                              end->tx_rsp.cause == CAUSE_CONFLICT_SIB;
        log_.expect(committed || conflict,
                    "TXEND of thread %d returned status %d cause %s, a commit or CONFLICT_SIB expected", loader,
                    end->tx_rsp.status, cause_name(end->tx_rsp.cause));
        if (c.store_tracked) expect_commit(writer);
        break;
      }
      default:
        break;
    }
  }

  void finish() {
    env_.per_cycle = nullptr;
    settle(env_);
  }

  // A misplaced round closes what it opened, so the next round starts idle
  void abandon() {
    env_.per_cycle = nullptr;
    env_.wait_idle(10000);
    for (int t = 0; t < 2; ++t)
      if (env_.ref.thread(t).depth > 0) env_.do_tx(t, OP_TXABORT);
    settle(env_);
  }

  Env& env_;
  RoundLog log_;
  uint64_t start_ = 0;
  AbortNotes notes_;
};

std::vector<Case> sweep() {
  std::vector<Case> cases;

  // Store at acceptance, load 1 to 3 cycles later
  for (int store_tracked = 0; store_tracked < 2; ++store_tracked)
    for (int load_tracked = 0; load_tracked < 2; ++load_tracked)
      for (int loader = 0; loader < 2; ++loader)
        for (int port = 0; port < 2; ++port)
          for (int other_word = 0; other_word < 2; ++other_word)
            for (int gap = 1; gap <= 3; ++gap) {
              Case c;
              c.gap = gap;
              c.port = port;
              c.other_word = other_word;
              c.loader = loader;
              c.load_tracked = load_tracked;
              c.store_tracked = store_tracked;
              cases.push_back(c);
            }

  // Control rows, the store queued behind a parked miss
  for (int loader = 0; loader < 2; ++loader) {
    for (int entry : {kHeldPastClose, kHeldPastPerform})
      for (int load_tracked = 0; load_tracked < 2; ++load_tracked) {
        Case c;
        c.entry = entry;
        c.loader = loader;
        c.load_tracked = load_tracked;
        cases.push_back(c);
      }
    Case late;
    late.entry = kReleasedAtClose;
    late.loader = loader;
    late.load_tracked = true;
    cases.push_back(late);
    Case tracked;
    tracked.entry = kHeldPastClose;
    tracked.loader = loader;
    tracked.load_tracked = true;
    tracked.store_tracked = true;
    cases.push_back(tracked);
  }
  return cases;
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================
// A line is modified and both store queues are empty. A full store of one
// thread to a word of the line is accepted in T, and a load of the other
// thread to that word or another word of the line follows in T+1 to T+3 on
// either port. The store enters the pipe at acceptance and is ordered first.
// An untracked store is seen by the load and aborts nothing. A tracked store
// sets W first, so the load aborts the writer, returns LD_REPLAY and then the
// old value. The control rows queue the store behind a parked miss of its
// thread, and the load must return the old value.
STV_TEST(order_store_then_load) {
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  Rounds(env, "order_store_then_load").run(sweep());
}
