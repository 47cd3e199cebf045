// =============================================================================
// review_order_seq.cpp : stores ordered ahead of held and blocked loads
// =============================================================================
#include <cstdio>
#include <string>

#include "copy_steps.h"
#include "order_steps.h"
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kHeldBase = 0x81180000ull;
constexpr uint64_t kFullBase = 0x811c0000ull;
constexpr uint64_t kMissBase = 0x81240000ull;
constexpr uint64_t kWait = 4000;
constexpr int kWordA = 3;
constexpr int kWordB = 5;

// =============================================================================
// Store ahead of a load held in T+1
// =============================================================================
struct HeldCase {
  int port = 0;
  int loader = 0;
  bool tracked = false;
};

std::string describe(const HeldCase& c) {
  char text[160];
  snprintf(text, sizeof text, "port %d, %s load of thread %d held in T+1, tracked store of thread %d a cycle ahead",
           c.port, c.tracked ? "tracked" : "untracked", c.loader, 1 - c.loader);
  return text;
}

void held_round(Env& env, const HeldCase& c, int round) {
  const std::string name = describe(c);
  const uint64_t line_a = kHeldBase + 4 * kLineBytes * uint64_t(round);
  const uint64_t word_a = line_a + 8 * kWordA;
  const uint64_t word_b = line_a + kLineBytes + 8 * kWordB;
  const uint64_t value_a = 0x0a0a000000000000ull | uint64_t(round) << 8 | 0x3a;
  const uint64_t old_value = 0xb0b0123456780000ull | uint64_t(round) << 8 | 0x0b;
  const uint64_t new_value = 0x1b1b876543210000ull | uint64_t(round) << 8 | 0x1b;
  const int writer = 1 - c.loader;

  // A with a single-bit error, B modified
  env.do_store(0, word_a, value_a ^ 0xffff);
  fence(env);
  if (!arm(env, reg::kInjData, 1, 5, 5)) return;
  env.do_store(0, word_a, value_a);
  if (!injected(env)) return;
  env.do_store(0, word_b, old_value);
  fence(env);
  if (Log::get().stopped()) return;
  if (c.tracked) env.do_tx(c.loader, OP_TXBEGIN);
  env.do_tx(writer, OP_TXBEGIN);

  // A in T, the store in T+1, B in T+2 so that its T+1 is the hold cycle
  const uint64_t start = env.cycle() + 2;
  OpP first = env.core.load(c.loader, word_a, SIZE_8, c.port);
  first->not_before = start;
  OpP store = env.core.store(writer, word_b, new_value);
  store->not_before = start + 1;
  OpP late = env.core.load(c.loader, word_b, SIZE_8, c.port);
  late->not_before = start + 2;

  AbortNotes notes;
  bool hold_seen = false;
  env.per_cycle = [&](uint64_t cycle) {
    notes.sample(env, cycle);
    if (cycle == start + 3) hold_seen = !env.out_.ld_ready[c.port];
  };
  env.run_until([&] { return first->done && late->done && store->accepted; }, kWait, "the loads and the store");
  env.run(8);
  env.per_cycle = nullptr;
  if (Log::get().stopped()) return;

  RoundChecks checks(env);
  checks.prefix("round " + std::to_string(round) + ": " + name);
  const bool placed = first->first_accept == start && store->accept_cycle == start + 1 &&
                      late->first_accept == start + 2 && hold_seen;
  checks.expect(placed, "A in T+%lld, store in T+%lld, B in T+%lld, hold in T+3 %s",
                (long long)(first->first_accept - start), (long long)(store->accept_cycle - start),
                (long long)(late->first_accept - start), hold_seen ? "seen" : "missing");
  if (!placed) return;

  // The store is ordered first, so B meets the writer's W bit
  checks.expect(late->ld_rsp.status == LD_OK && late->ld_rsp.data == old_value && late->replays > 0,
                "the load of B returned %s 0x%llx after %d replays, LD_OK 0x%llx after a replay expected",
                status_name(late->ld_rsp.status), (unsigned long long)late->ld_rsp.data, late->replays,
                (unsigned long long)old_value);
  checks.conflict_note(notes, writer, "the writer");
  checks.no_note(notes, c.loader, "the loader");

  // Close both
  if (c.tracked) checks.commit(env.do_tx(c.loader, OP_TXEND), "the loader's TXEND");
  env.do_tx(writer, OP_TXABORT);
  fence(env);

  checks.load(env.do_load(c.loader, word_b), "a later load of B", old_value);
  if (env.opt.verbose) printf("review_order_held_store: round %d: %s\n", round, name.c_str());
}

// =============================================================================
// Store ahead of a load while the store data buffer is full
// =============================================================================
// Sixteen dirty lines whose copies for thread 0 take every writeback entry
// while their RSP_COMP is held
bool fill_writeback_buffer(Env& env, WritebackLog& log, uint64_t base, uint64_t tag) {
  for (int k = 0; k < kWbEntries; ++k)
    env.do_store(0, base + kLineBytes * uint64_t(k), 0x1100000000000000ull | tag | uint64_t(k));
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
  hold_writebacks(env);
  env.do_tx(0, OP_TXBEGIN);
  for (int k = 0; k < kWbEntries; ++k)
    env.core.store(0, base + kLineBytes * uint64_t(k) + 8, 0x3300000000000000ull | tag | uint64_t(k));
  const bool full = env.run_until([&] { return log.outstanding() == kWbEntries; }, kWait, "a full writeback buffer");
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "thread 0's sixteen copies ended with %d", end->tx_rsp.status);
  return full;
}

void full_round(Env& env, bool store_tracked, int round) {
  const char* name = store_tracked ? "tracked store of thread 1" : "untracked store of thread 1";
  const uint64_t base = kFullBase + 0x10000ull * uint64_t(round);
  const uint64_t copy_line = base + kLineBytes * uint64_t(kWbEntries);
  const uint64_t word = base + kLineBytes * uint64_t(kWbEntries + 1) + 8 * kWordB;
  const uint64_t tag = uint64_t(round) << 8;
  const uint64_t old_value = 0xc0c0000000000000ull | tag | 0x0c;
  const uint64_t new_value = 0xd1d1000000000000ull | tag | 0x1d;

  PortWatch watch(env);
  WritebackLog log(env, watch);

  // The copied line and the loaded word are modified
  for (int w = 0; w < kLineWords; ++w) env.do_store(0, copy_line + 8 * uint64_t(w), 0x2200000000000000ull | tag | w);
  env.do_store(0, word, old_value);
  fence(env);
  if (!fill_writeback_buffer(env, log, base, tag)) {
    release_writebacks(env);
    return;
  }

  // Thread 0's stores to every word of the line wait for its copy, one
  // buffer entry each
  env.do_tx(0, OP_TXBEGIN);
  for (int w = 0; w < kLineWords; ++w) env.core.store(0, copy_line + 8 * uint64_t(w), 0x4400000000000000ull | tag | w);
  env.run(40);
  if (store_tracked) env.do_tx(1, OP_TXBEGIN);

  // Store of thread 1 with both queues empty, thread 0's load a cycle later
  const uint64_t store_at = env.cycle() + 2;
  OpP store = env.core.store(1, word, new_value);
  store->not_before = store_at;
  OpP load = env.core.load(0, word, SIZE_8, 0);
  load->not_before = store_at + 1;

  AbortNotes notes;
  watch.each_cycle = [&](uint64_t cycle) { notes.sample(env, cycle); };
  env.run_until([&] { return load->done && store->accepted; }, kWait, "the load and the store");
  env.run(40);
  release_writebacks(env);
  env.run(40);
  watch.each_cycle = nullptr;
  if (Log::get().stopped()) return;

  RoundChecks checks(env);
  checks.prefix("round " + std::to_string(round) + " (" + name + ")");
  const bool placed = store->accept_cycle == store_at && load->first_accept == store_at + 1 && load->tracked;
  checks.expect(placed, "the store was accepted in %llu and the tracked load in %llu, %llu and %llu planned",
                (unsigned long long)store->accept_cycle, (unsigned long long)load->first_accept,
                (unsigned long long)store_at, (unsigned long long)store_at + 1);
  if (!placed) return;

  // The store is ordered first. An untracked one is seen, and a tracked one
  // makes the load abort thread 1 and replay.
  const uint64_t want = store_tracked ? old_value : new_value;
  checks.load(load, "the load", want);
  checks.no_note(notes, 0, "thread 0");
  if (store_tracked) checks.conflict_note(notes, 1, "thread 1");

  // Close both
  checks.commit(env.do_tx(0, OP_TXEND), "thread 0's TXEND");
  if (store_tracked) env.do_tx(1, OP_TXABORT);
  fence(env);
  if (env.opt.verbose) printf("review_order_sdb_full: round %d: %s\n", round, name);
}

// =============================================================================
// Liveness of a tracked miss across TX operations
// =============================================================================
enum Wait { kNested, kSuspend, kWrap, kWrapJoin };
const char* const kWaitName[] = {"an inner TXBEGIN", "TXSUSPEND and TXRESUME",
                                 "TXABORT and 256 TXBEGINs", "TXABORT and 256 TXBEGINs after a sibling miss"};

void miss_round(Env& env, FillHold& hold, int port, int wait, int round) {
  const char* name = kWaitName[wait];
  const uint64_t line = kMissBase + 4 * kLineBytes * uint64_t(round);
  const bool wrap = wait == kWrap || wait == kWrapJoin;
  RoundChecks checks(env);
  checks.prefix("round " + std::to_string(round) + " (port " + std::to_string(port) + ", " + name + ")");

  // Thread 0's tracked miss waits for its fill, joined to a sibling miss in
  // the last case
  hold.arm(line);
  OpP sibling;
  if (wait == kWrapJoin) {
    sibling = env.core.load(1, line, SIZE_8, 1 - port);
    if (!hold.wait_held()) return;
  }
  env.do_tx(0, OP_TXBEGIN);
  OpP load = env.core.load(0, line, SIZE_8, port);
  if (!hold.wait_held()) return;
  env.run(20);

  // TX operations during the wait
  if (wait == kNested) {
    env.do_tx(0, OP_TXBEGIN);
  } else if (wait == kSuspend) {
    env.do_tx(0, OP_TXSUSPEND);
    env.do_tx(0, OP_TXRESUME);
  } else {
    // TXEND must wait for the load, so each transaction ends in TXABORT
    env.core.txabort_passes_loads = true;
    env.do_tx(0, OP_TXABORT);
    for (int k = 0; k < 255 && !Log::get().stopped(); ++k) {
      env.do_tx(0, OP_TXBEGIN);
      env.do_tx(0, OP_TXABORT);
    }
    env.core.txabort_passes_loads = false;
    env.do_tx(0, OP_TXBEGIN);
  }
  checks.expect(!load->done, "the load answered %s before its fill", status_name(load->ld_rsp.status));

  AbortNotes notes;
  env.per_cycle = [&](uint64_t cycle) { notes.sample(env, cycle); };
  hold.release();
  env.wait(load, kWait);
  if (sibling) env.wait(sibling, kWait);
  if (Log::get().stopped()) {
    env.per_cycle = nullptr;
    return;
  }

  // A live load answers with the line and puts it in the read set. One of an
  // ended transaction answers LD_ABORTED and leaves the open one alone.
  const uint64_t want = env.serial.committed(line);
  if (wrap) {
    checks.expect(load->ld_rsp.status == LD_ABORTED,
                  "the load of the aborted transaction returned %s 0x%llx, LD_ABORTED expected",
                  status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data);
  } else {
    checks.load(load, "the load", want);
  }
  env.do_store(1, line + 8, 0x5a5a000000000000ull | uint64_t(round));
  env.run(20);
  env.per_cycle = nullptr;
  if (wrap)
    checks.no_note(notes, 0, "the open transaction");
  else
    checks.conflict_note(notes, 0, "the transaction that read the line");

  // Close
  if (wait == kNested) env.do_tx(0, OP_TXEND);
  OpP end = env.do_tx(0, OP_TXEND);
  const int status = wrap ? TX_OK : TX_ABORTED;
  checks.expect(end->tx_rsp.status == status, "TXEND returned status %d cause %s, %d expected", end->tx_rsp.status,
                cause_name(end->tx_rsp.cause), status);
  if (end->tx_rsp.status == TX_ABORTED && end->tx_rsp.depth != 0) env.do_tx(0, OP_TXABORT);
  fence(env);
  if (env.opt.verbose) printf("review_miss_live: round %d: port %d, %s\n", round, port, name);
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================
// Thread `loader` loads word A, which holds a single-bit error, in cycle T, so
// its pipe holds in T+3. The sibling's tracked store to word B of another
// modified line is accepted in T+1 with both store queues empty, and the load
// of B follows in T+2, so its T+1 falls in the hold cycle. The store was
// accepted first and is ordered first (interface specification, sections 4.2
// and 8), so the load meets the writer's W bit, aborts the writer with
// CONFLICT_SIB and replays, and the loader's own transaction commits.
STV_TEST(review_order_held_store) {
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  int round = 0;
  for (int port = 0; port < 2; ++port)
    for (int loader = 0; loader < 2; ++loader)
      for (int tracked = 0; tracked < 2; ++tracked) {
        if (Log::get().stopped()) break;
        HeldCase c;
        c.port = port;
        c.loader = loader;
        c.tracked = tracked;
        held_round(env, c, round++);
      }
  printf("review_order_held_store: %d rounds\n", round);
}

// Every writeback entry is held, and eight tracked stores of thread 0 wait in
// the store data buffer for the clean copy of their line, which fills it.
// Thread 1 then stores to a modified line with both store queues empty, so
// the store enters the pipe in its acceptance cycle, and thread 0's tracked
// load of that word follows a cycle later. The store is ordered first
// (sections 4.2, 4.5 and 8): an untracked one is seen by the load and a
// tracked one is aborted by it, and thread 0's transaction commits.
STV_TEST(review_order_sdb_full) {
  bring_up(env);
  int round = 0;
  for (int store_tracked = 0; store_tracked < 2; ++store_tracked) {
    if (Log::get().stopped()) break;
    full_round(env, store_tracked, round++);
  }
  printf("review_order_sdb_full: %d rounds\n", round);
}

// Thread 0's tracked load misses and its fill is held at the home node while
// the thread runs TX operations. Across an inner TXBEGIN, or a TXSUSPEND and
// TXRESUME, the transaction stays live, so the load returns the line and a
// later sibling store to it aborts the thread (sections 4.3, 5.1 and 5.3).
// After TXABORT and 256 more TXBEGINs, each but the last closed by TXABORT,
// which bring the 8-bit sequence number back to that of the aborted
// transaction, the load returns
// LD_ABORTED and the open transaction commits although the sibling has
// stored to the line (section 5.2). The last case joins the load to an
// untracked miss of the sibling on the other port.
STV_TEST(review_miss_live) {
  bring_up(env);
  env.apb_write(reg::kFabTimeout, 0xffff);
  env.home.config().fab_timeout = 0xffff;
  FillHold hold(env);
  int round = 0;
  for (int port = 0; port < 2; ++port)
    for (int wait : {kNested, kSuspend, kWrap, kWrapJoin}) {
      if (Log::get().stopped()) break;
      miss_round(env, hold, port, wait, round++);
    }
  printf("review_miss_live: %d rounds\n", round);
}
