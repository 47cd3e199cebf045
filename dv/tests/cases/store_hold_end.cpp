// =============================================================================
// store_hold_end.cpp : stores meeting the end of a hold
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <string>

#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80e80000ull;

// A store held for the token holder is run again when the hold ends, which
// must come well before the 65-cycle fallback of a parked store. A store that
// meets a snoop may also need an UPGRADE or a miss at the fabric latency.
constexpr uint64_t kHoldBound = 48;
constexpr uint64_t kSnoopBound = 200;
constexpr uint64_t kWait = 6000;

struct Outcome {
  uint64_t performed = 0;  // answer of the thread's next TXSTAT
  bool stranded = false;
};

// The store, then a TXSTAT of its thread, which waits until it is performed
Outcome store_then_stat(Env& env, const OpP& store, uint64_t hold_end_guess, uint64_t bound, const char* what) {
  Outcome out;
  OpP stat = env.core.txop(store->thread, OP_TXSTAT);
  env.run_until([&] { return stat->done; }, kWait, what);
  out.performed = stat->done ? stat->done_cycle : 0;
  out.stranded = !stat->done || out.performed > hold_end_guess + bound;
  return out;
}

// Both threads load the word and find the store's value
void check_value(Env& env, uint64_t addr, uint64_t want, const std::string& what) {
  for (int t = 0; t < 2; ++t) {
    OpP load = env.do_load(t, addr);
    EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
           "%s: thread %d then loaded %s 0x%llx, the store wrote 0x%llx", what.c_str(), t,
           status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
  }
}

}  // namespace

// Thread 0 holds the token and has read line A. Thread 1 stores to A, so the
// store parks on the escalation hold, and thread 0 ends its transaction by
// TXEND (commit) or TXABORT. The store is accepted a swept number of cycles
// before or after the TXEND or TXABORT, so that in some round its S1 or S2
// falls in the cycle of the flash. Every store must be performed within the
// bound after the end of the transaction, and both threads then read its
// value. A commit must return OK, because the hold keeps the sibling store
// from aborting the holder.
STV_TEST(store_hold_end_commit) {
  bring_up(env);
  int round = 0;
  uint64_t worst = 0;
  for (int ending : {OP_TXEND, OP_TXABORT}) {
    for (int delay = -8; delay <= 6 && !Log::get().stopped(); ++delay, ++round) {
      const uint64_t a = kBase + 0x100 * uint64_t(round);
      const uint64_t value = 0x4e1d000000000000ull | uint64_t(round);
      saturate_aborts(env, 0, a + 0x40);
      env.do_tx(0, OP_TXBEGIN, true);
      EXPECT(env, env.ref.thread(0).escalated, "round %d: the fifth constrained TXBEGIN did not escalate", round);
      env.do_load(0, a);
      env.wait_idle();

      // End of the holder's transaction and the sibling store around it
      const uint64_t start = env.cycle() + 20;
      OpP end = env.core.txop(0, ending);
      end->not_before = start;
      OpP store = env.core.store(1, a, value);
      store->not_before = uint64_t(int64_t(start) + delay);
      env.run_until([&] { return end->done && store->done; }, kWait, "the end and the sibling store");
      const Outcome out =
          store_then_stat(env, store, end->done_cycle, kHoldBound, "the TXSTAT behind the sibling store");
      const int64_t offset = int64_t(store->accept_cycle) - int64_t(end->accept_cycle);
      if (out.performed > end->done_cycle) worst = std::max<uint64_t>(worst, out.performed - end->done_cycle);

      if (ending == OP_TXEND)
        EXPECT(env, end->tx_rsp.status == TX_OK,
               "%s, store %lld cycles from it: the escalated TXEND returned %s with cause %s", op_name(ending),
               (long long)offset, end->tx_rsp.status ? "ABORTED" : "OK", cause_name(end->tx_rsp.cause));
      EXPECT(env, !out.stranded,
             "%s, store %lld cycles from it: thread 1's store was not performed within %llu cycles of the %s "
             "answer (TXSTAT %s)",
             op_name(ending), (long long)offset, (unsigned long long)kHoldBound, op_name(ending),
             out.performed ? ("answered in cycle " + std::to_string(out.performed)).c_str() : "never answered");
      if (Log::get().stopped()) break;
      check_value(env, a, value,
                  std::string(op_name(ending)) + ", store " + std::to_string(offset) + " cycles from it");
      env.wait_idle();
    }
  }
  printf("store_hold_end_commit: %d rounds, a parked store performed at most %llu cycles after the holder's answer\n",
         round, (unsigned long long)worst);
}

// Thread 0 holds the token and has read lines A and B. A snoop of B opens the
// RETRY window, and thread 1 stores to A a swept number of cycles around the
// close of the window, 2,048 cycles after the snoop's decision. A store that
// meets the window parks and is run again when it closes, and one after the
// close aborts the holder at once. Either way the store must be performed
// within the bound after the close and the holder must abort.
STV_TEST(store_hold_end_window) {
  bring_up(env);
  int round = 0;
  for (int delay = kRetryWindow - 6; delay <= kRetryWindow + 8 && !Log::get().stopped(); ++delay, ++round) {
    const uint64_t a = kBase + 0x10000 + 0x100 * uint64_t(round);
    const uint64_t b = a + 0x40;
    const uint64_t value = 0x3d1e000000000000ull | uint64_t(round);
    saturate_aborts(env, 0, a + 0x80);
    env.do_tx(0, OP_TXBEGIN, true);
    EXPECT(env, env.ref.thread(0).escalated, "delay %d: the fifth constrained TXBEGIN did not escalate", delay);
    env.do_load(0, a);
    env.do_load(0, b);
    env.wait_idle();

    // Snoop of B, then the store
    uint64_t arrival = 0;
    env.per_cycle = [&](uint64_t c) {
      if (!arrival && env.in_.snp_valid && env.in_.snp.line == line_of(b)) arrival = c;
    };
    env.home.send_snoop_to_l1(SNP_INV, line_of(b), env.cycle());
    env.run_until([&] { return arrival != 0; }, 200, "the snoop of B");
    env.per_cycle = nullptr;
    if (!arrival) break;
    OpP store = env.core.store(1, a, value);
    store->not_before = arrival + uint64_t(delay);
    env.run_until([&] { return store->done; }, kWait, "the store to A");
    const Outcome out =
        store_then_stat(env, store, arrival + kRetryWindow, kHoldBound, "the TXSTAT behind the store to A");
    env.run_until([&] { return env.ref.thread(0).doomed; }, kWait, "the abort of the holder");
    OpP end = env.do_tx(0, OP_TXEND);
    const int64_t offset = int64_t(store->accept_cycle) - int64_t(arrival);
    printf("store_hold_end_window: store %lld cycles after the snoop, performed %lld cycles after it, holder %s\n",
           (long long)offset, out.performed ? (long long)(out.performed - arrival) : -1ll,
           cause_name(end->tx_rsp.cause));
    EXPECT(env, !out.stranded,
           "store %lld cycles after the window's snoop: not performed within %llu cycles of the close (TXSTAT %s)",
           (long long)offset, (unsigned long long)kHoldBound,
           out.performed ? ("answered in cycle " + std::to_string(out.performed)).c_str() : "never answered");
    EXPECT(env, end->tx_rsp.status == TX_ABORTED,
           "store %lld cycles after the window's snoop: the holder's TXEND returned OK", (long long)offset);
    if (Log::get().stopped()) break;
    check_value(env, a, value, "store " + std::to_string(offset) + " cycles after the window's snoop");
    env.wait_idle();
  }
}

// Thread 0 or thread 1 stores to line A, held exclusive and clean, a swept
// number of cycles after an SNP_SHARED or SNP_INV of A arrives, so that the
// store meets the snoop's line interlock and its end. The store must be performed, through an UPGRADE
// when the snoop has downgraded the line, and memory must then hold it.
STV_TEST(store_hold_end_snoop) {
  bring_up(env);
  int round = 0;
  for (int snoop_op : {SNP_SHARED, SNP_INV}) {
    for (int delay = 0; delay <= 16 && !Log::get().stopped(); ++delay, ++round) {
      const uint64_t a = kBase + 0x20000 + 0x40 * uint64_t(round);
      const uint64_t value = 0x5a0b000000000000ull | uint64_t(round);
      env.do_load(0, a);
      env.wait_idle();
      uint64_t arrival = 0;
      env.per_cycle = [&](uint64_t c) {
        if (!arrival && env.in_.snp_valid && env.in_.snp.line == line_of(a)) arrival = c;
      };
      env.home.send_snoop_to_l1(snoop_op, line_of(a), env.cycle());
      env.run_until([&] { return arrival != 0; }, 200, "the snoop of A");
      env.per_cycle = nullptr;
      if (!arrival) break;
      OpP store = env.core.store(delay & 1, a, value);
      store->not_before = arrival + uint64_t(delay);
      env.run_until([&] { return store->done; }, kWait, "the store to A");
      const Outcome out = store_then_stat(env, store, arrival, kSnoopBound, "the TXSTAT behind the store to A");
      EXPECT(env, !out.stranded, "%s, store %d cycles after it: not performed within %llu cycles (TXSTAT %s)",
             snoop_op == SNP_INV ? "SNP_INV" : "SNP_SHARED", delay, (unsigned long long)kSnoopBound,
             out.performed ? ("answered in cycle " + std::to_string(out.performed)).c_str() : "never answered");
      if (Log::get().stopped()) break;
      check_value(env, a, value, std::string(snoop_op == SNP_INV ? "SNP_INV" : "SNP_SHARED") + ", store " +
                                     std::to_string(delay) + " cycles after it");
      env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
      env.wait_idle(10000);
      const uint64_t held = env.home.memory(line_of(a)).word[0];
      EXPECT(env, held == value, "store %d cycles after the snoop: memory holds 0x%llx, the store wrote 0x%llx", delay,
             (unsigned long long)held, (unsigned long long)value);
    }
  }
}
