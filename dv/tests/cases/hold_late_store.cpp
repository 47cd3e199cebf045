// =============================================================================
// hold_late_store.cpp : loads held by a correction against same-cycle stores
// =============================================================================
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "order_steps.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr int kWordA = 3;
constexpr int kWordB = 5;
constexpr uint64_t kWait = 2000;

// Slot of the load of B, and whether a load of B is accepted in T+1 as well
const std::pair<int, bool> kSlots[] = {{1, false}, {2, false}, {2, true}};

enum Error { kSingleBit, kPoison, kNoError };
const char* const kErrorName[] = {"single-bit hold", "poison hold", "no hold"};

struct Case {
  int port = 0;
  int error = kSingleBit;
  int slot = 2;
  bool filler = false;
  int loader = 0;
  bool sibling = false;
  bool before = false;
  int size = SIZE_8;
  bool tracked = false;
  bool store_tracked = false;
};

std::string describe(const Case& c) {
  char text[240];
  snprintf(text, sizeof text,
           "port %d, %s, load of B in T+%d%s, thread %d, %d bytes, %s, store by thread %d%s %s", c.port,
           kErrorName[c.error], c.slot, c.filler ? " after a load of B in T+1" : "", c.loader,
           size_bytes(c.size), c.tracked ? "tracked" : "untracked", c.sibling ? 1 - c.loader : c.loader,
           c.store_tracked ? " in a transaction" : "",
           c.before ? "one cycle before the load" : "in the cycle of the load");
  return text;
}

// Dirty word with one flipped bit, or two for an uncorrectable word
bool plant_error(Env& env, uint64_t addr, uint64_t value, bool poison) {
  env.do_store(0, addr, value ^ 0xffff);
  fence(env);
  if (poison) env.ref.provoked.ecc = true;
  if (!(poison ? arm(env, reg::kInjData, 3, 5, 40) : arm(env, reg::kInjData, 1, 5, 5))) return false;
  env.do_store(0, addr, value);
  if (!injected(env)) return false;
  fence(env);
  return !Log::get().stopped();
}

// Bytes of a word that a load of `size` at `addr` returns
uint64_t lanes(uint64_t word, uint64_t addr, int size) {
  const int shift = 8 * int(addr & 7);
  const uint64_t bits = size == SIZE_8 ? ~uint64_t(0) : (uint64_t(1) << (8 * size_bytes(size))) - 1;
  return (word >> shift) & bits;
}

// =============================================================================
// One round
// =============================================================================
class Rounds {
 public:
  Rounds(Env& env, const char* name, uint64_t base) : env_(env), name_(name), base_(base), checks_(env) {}

  void run(const std::vector<Case>& cases) {
    for (const Case& c : cases) {
      if (Log::get().stopped()) break;
      one(c);
      ++round_;
    }
    printf("%s: %d rounds\n", name_, round_);
  }

 private:
  bool landed(const OpP& op, uint64_t cycle, const char* what) {
    return checks_.expect(op->accepted && op->first_accept == cycle && op->replays == 0,
                          "the %s was accepted %lld cycles after T (%d replays), %llu planned", what,
                          (long long)(op->first_accept - start_), op->replays, (unsigned long long)(cycle - start_));
  }

  // A tracked load that answers in or after the cycle of its abort note
  // returns LD_ABORTED, so the status check follows the observed note
  bool aborted(const Case& c, const OpP& op) const {
    return c.tracked && notes_.cycle[c.loader] && op->done_cycle >= notes_.cycle[c.loader];
  }

  void expect_load(const Case& c, const OpP& op, const char* what, uint64_t due, int status, uint64_t data) {
    checks_.expect(op->done && op->done_cycle == due, "the %s answered in T+%lld, T+%llu expected", what,
                   (long long)(op->done_cycle - start_), (unsigned long long)(due - start_));
    if (aborted(c, op)) {
      checks_.expect(op->ld_rsp.status == LD_ABORTED,
                     "the %s answered %s in T+%lld, at or after the abort note in T+%lld", what,
                     status_name(op->ld_rsp.status), (long long)(op->done_cycle - start_),
                     (long long)(notes_.cycle[c.loader] - start_));
      return;
    }
    checks_.expect(op->ld_rsp.status == status && op->ld_rsp.data == data,
                   "the %s returned %s 0x%llx, %s 0x%llx expected", what, status_name(op->ld_rsp.status),
                   (unsigned long long)op->ld_rsp.data, status_name(status), (unsigned long long)data);
  }

  void one(const Case& c) {
    const std::string name = describe(c);
    checks_.prefix(std::string(name_) + ": " + name);
    const uint64_t line_a = base_ + 4 * kLineBytes * uint64_t(round_);
    const uint64_t word_a = line_a + 8 * kWordA;
    const uint64_t word_b = line_a + kLineBytes + 8 * kWordB;
    const uint64_t addr_b = word_b + (c.size == SIZE_4 ? 4 : 0);
    const uint64_t value_a = 0x0a0a000000000000ull | uint64_t(round_) << 8 | 0x3a;
    const uint64_t old_value = 0xb0b0123456780000ull | uint64_t(round_) << 8 | 0x0b;
    const uint64_t new_value = 0x1b1b876543210000ull | uint64_t(round_) << 8 | 0x1b;
    const int other = 1 - c.loader;
    const int store_thread = c.sibling ? other : c.loader;

    // A with its error, B modified and holding the old value
    if (c.error == kNoError)
      env_.do_store(0, word_a, value_a);
    else if (!plant_error(env_, word_a, value_a, c.error == kPoison))
      return;
    env_.do_store(0, word_b, old_value);
    fence(env_);
    if (Log::get().stopped()) return;

    if (c.tracked || c.store_tracked) {
      OpP begin = env_.do_tx(c.tracked ? c.loader : store_thread, OP_TXBEGIN);
      checks_.expect(begin->tx_rsp.status == TX_OK, "TXBEGIN returned status %d", begin->tx_rsp.status);
    }

    // Schedule
    start_ = env_.cycle() + 2;
    const uint64_t load_at = start_ + uint64_t(c.slot);
    const uint64_t store_at = c.before ? load_at - 1 : load_at;
    OpP first = env_.core.load(c.loader, word_a, SIZE_8, c.port);
    first->not_before = start_;
    OpP filler;
    if (c.filler) {
      filler = env_.core.load(c.loader, addr_b, c.size, c.port);
      filler->not_before = start_ + 1;
    }
    OpP store;
    if (!c.sibling && c.before) store = env_.core.store(store_thread, word_b, new_value);
    OpP late = env_.core.load(c.loader, addr_b, c.size, c.port);
    late->not_before = load_at;
    if (c.sibling || !c.before) store = env_.core.store(store_thread, word_b, new_value);
    store->not_before = store_at;

    // Ready in the hold cycle and the first abort note of each thread
    const uint64_t held = c.error == kNoError ? 0 : 1;
    bool hold_ready = true;
    notes_.clear();
    env_.per_cycle = [&](uint64_t cycle) {
      if (cycle == start_ + 3) hold_ready = env_.out_.ld_ready[c.port];
      notes_.sample(env_, cycle);
    };
    env_.run_until([&] { return first->done && late->done && store->accepted && (!filler || filler->done); },
                   kWait, "the loads and the store");
    env_.run(8);
    if (Log::get().stopped()) {
      env_.per_cycle = nullptr;
      return;
    }

    bool placed = landed(first, start_, "load of A") && landed(late, load_at, "load of B") &&
                  landed(store, store_at, "store");
    if (filler) placed = placed && landed(filler, start_ + 1, "load of B in T+1");
    if (!placed) {
      env_.per_cycle = nullptr;
      return;
    }

    if (c.store_tracked)
      checks_.expect(store->tracked && !first->tracked && !late->tracked,
                     "the store was %s and the load of B %s at acceptance", store->tracked ? "tracked" : "untracked",
                     late->tracked ? "tracked" : "untracked");

    // Responses and the hold
    const uint64_t seen_b = lanes(c.before ? new_value : old_value, addr_b, c.size);
    const bool poison = c.error == kPoison;
    expect_load(c, first, "load of A", start_ + 3 + held, poison ? LD_POISON : LD_OK, poison ? 0 : value_a);
    checks_.expect(hold_ready != bool(held), "ld_req_ready_o[%d] was %s in T+3", c.port, hold_ready ? "high" : "low");
    if (filler) expect_load(c, filler, "load of B in T+1", start_ + 4 + held, LD_OK, lanes(old_value, addr_b, c.size));
    expect_load(c, late, "load of B", load_at + 3 + held, LD_OK, seen_b);

    // Close the transaction, then the store must hold the word
    if (c.tracked) {
      const bool conflict = c.sibling && !c.before;
      OpP end = env_.do_tx(c.loader, OP_TXEND);
      if (conflict) {
        checks_.conflict_note(notes_, c.loader, "the loader");
        checks_.conflict_end(end, "TXEND");
      } else {
        checks_.expect(!notes_.cycle[c.loader] && end->tx_rsp.status == TX_OK,
                       "the transaction ended with status %d cause %s, a commit expected", end->tx_rsp.status,
                       cause_name(end->tx_rsp.cause));
      }
    }

    // The untracked load is ordered first and must leave the store's transaction alone
    if (c.store_tracked) {
      OpP end = env_.do_tx(store_thread, OP_TXEND);
      for (int t = 0; t < 2; ++t) checks_.no_note(notes_, t, thread_name(t));
      checks_.commit(end, "TXEND of " + thread_name(store_thread));
    }
    env_.per_cycle = nullptr;
    fence(env_);

    checks_.load(env_.do_load(c.loader, word_b), "a later load of B", new_value);
    const uint64_t memory = memory_word(env_, word_b);
    checks_.expect(memory == new_value, "memory holds 0x%llx for B, the store wrote 0x%llx", (unsigned long long)memory,
                   (unsigned long long)new_value);
    if (env_.opt.verbose) printf("%s: %s\n", name_, name.c_str());
  }

  Env& env_;
  const char* name_;
  uint64_t base_;
  RoundChecks checks_;
  int round_ = 0;
  uint64_t start_ = 0;
  AbortNotes notes_;
};

void start(Env& env) {
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
}

// Single-bit hold on port 0, both loader threads, with and without a load in
// T+1, 8 and 4 bytes, store with the load and one cycle ahead of it
std::vector<Case> sweep(int slot, bool sibling) {
  std::vector<Case> cases;
  for (int loader = 0; loader < 2; ++loader)
    for (int filler = 0; filler < (slot == 2 ? 2 : 1); ++filler)
      for (int size : {SIZE_8, SIZE_4})
        for (int before = 0; before < 2; ++before) {
          Case c;
          c.slot = slot;
          c.filler = filler;
          c.loader = loader;
          c.sibling = sibling;
          c.size = size;
          c.before = before;
          cases.push_back(c);
        }
  return cases;
}

// Tracked loads of both threads with and without a hold, own and sibling
// stores, with the load and one cycle ahead of it
std::vector<Case> tracked_sweep(int port) {
  std::vector<Case> cases;
  for (int error : {kSingleBit, kNoError})
    for (int loader = 0; loader < 2; ++loader)
      for (int slot : {1, 2})
        for (int sibling = 0; sibling < 2; ++sibling)
          for (int before = 0; before < 2; ++before) {
            Case c;
            c.port = port;
            c.error = error;
            c.tracked = true;
            c.loader = loader;
            c.slot = slot;
            c.sibling = sibling;
            c.before = before;
            cases.push_back(c);
          }
  return cases;
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================
// Word A of one modified line holds a planted data error and word B of
// another holds the old value. Thread `loader` loads A on the port in cycle T,
// so the pipe holds in T+3, and loads B in T+1 or T+2, which answers one cycle
// late. A full store to B is accepted with the load of B or one cycle before
// it. A store accepted with the load is ordered after it, whichever thread
// made it, and one accepted a cycle earlier is seen (interface specification,
// sections 4.2 and 8). The store's value must reach later loads and memory.
STV_TEST(hold_late_t2_own) {
  start(env);
  Rounds(env, "hold_late_t2_own", 0x80f00000ull).run(sweep(2, false));
}

STV_TEST(hold_late_t2_sibling) {
  start(env);
  Rounds(env, "hold_late_t2_sibling", 0x80f40000ull).run(sweep(2, true));
}

STV_TEST(hold_late_t1_own) {
  start(env);
  Rounds(env, "hold_late_t1_own", 0x80f80000ull).run(sweep(1, false));
}

STV_TEST(hold_late_t1_sibling) {
  start(env);
  Rounds(env, "hold_late_t1_sibling", 0x80fc0000ull).run(sweep(1, true));
}

// The hold comes from an uncorrectable word of a modified line, which an
// untracked load answers LD_POISON in T+4
STV_TEST(hold_late_poison) {
  start(env);
  std::vector<Case> cases;
  for (const auto& [slot, filler] : kSlots)
    for (int sibling = 0; sibling < 2; ++sibling)
      for (int size : {SIZE_8, SIZE_4})
        for (int before = 0; before < 2; ++before) {
          Case c;
          c.error = kPoison;
          c.slot = slot;
          c.filler = filler;
          c.sibling = sibling;
          c.size = size;
          c.before = before;
          cases.push_back(c);
        }
  Rounds(env, "hold_late_poison", 0x81000000ull).run(cases);
}

// Every load is tracked in a transaction of its thread. A sibling store
// accepted with the load of B aborts the loader with CONFLICT_SIB, and the
// load returns the old value or LD_ABORTED by the time of the note. An own
// store, or a sibling store one cycle ahead, lets the transaction commit.
// The sweep is repeated with a good word A, so that no pipe holds.
STV_TEST(hold_late_tracked) {
  start(env);
  Rounds(env, "hold_late_tracked", 0x81040000ull).run(tracked_sweep(0));
}

// The same sweep on load port 1
STV_TEST(hold_late_tracked_port1) {
  start(env);
  Rounds(env, "hold_late_tracked_port1", 0x81100000ull).run(tracked_sweep(1));
}

// The store of B is full and tracked, in a transaction that its thread began
// before T and that touches no other line, while every load is untracked. The
// load is ordered first and returns the old value, and the transaction must
// commit with no abort note on either thread. Both holds, both ports, and
// both thread roles are swept.
STV_TEST(hold_late_sibling_tx) {
  start(env);
  std::vector<Case> cases;
  for (int poison = 0; poison < 2; ++poison)
    for (int port = 0; port < 2; ++port)
      for (int loader = 0; loader < 2; ++loader)
        for (const auto& [slot, filler] : kSlots) {
          Case c;
          c.port = port;
          c.error = poison ? kPoison : kSingleBit;
          c.slot = slot;
          c.filler = filler;
          c.loader = loader;
          c.sibling = true;
          c.store_tracked = true;
          cases.push_back(c);
        }
  Rounds(env, "hold_late_sibling_tx", 0x810c0000ull).run(cases);
}

// Load port 1 with both kinds of hold
STV_TEST(hold_late_port1) {
  start(env);
  std::vector<Case> cases;
  for (int poison = 0; poison < 2; ++poison)
    for (const auto& [slot, filler] : kSlots)
      for (int sibling = 0; sibling < 2; ++sibling)
        for (int before = 0; before < 2; ++before) {
          Case c;
          c.port = 1;
          c.error = poison ? kPoison : kSingleBit;
          c.slot = slot;
          c.filler = filler;
          c.sibling = sibling;
          c.before = before;

          // Thread 1 loads in the sibling rounds, so thread 0 stores
          c.loader = sibling;
          cases.push_back(c);
        }
  Rounds(env, "hold_late_port1", 0x81080000ull).run(cases);
}
