// =============================================================================
// pipe_sibling_store_forward.cpp : sibling plain store under a load train
// =============================================================================
#include <vector>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x800d0000ull;
constexpr int kRounds = 16;
const uint64_t kAfter[] = {1, 2, 3, 5, 8};  // load offsets from the store's acceptance
}  // namespace

// X is modified in the L1 and both store queues are empty, so thread 1's plain
// store to word w of X looks X up in its acceptance cycle A and is performed
// without parking. Thread 0 loads word w in A-1 and A, and from a per-cycle
// hook in A+1, A+2, A+3, A+5 and A+8. A load and a sibling store of one line
// are ordered by acceptance, with the load first when both are accepted in
// one cycle (interface specification, section 8). A load accepted up to A
// must return the old value and every later one the store's. The load in
// A+1 is in its lookup while the store enters the store data buffer, so it
// can only take the store's bytes from the buffer search of its data cycle.
STV_TEST(pipe_sibling_store_forward) {
  bring_up(env);
  int reached = 0;
  for (int round = 0; round < kRounds && !Log::get().stopped(); ++round) {
    const uint64_t x = kBase + kLineBytes * uint64_t(round) + 8 * uint64_t(round % 8);
    const int port = round & 1;
    const uint64_t old_value = 0x1100000000000000ull | uint64_t(round);
    const uint64_t new_value = 0x7700000000000000ull | uint64_t(round);
    env.do_store(1, x, old_value);
    env.do_load(0, x);
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();

    // Loads before and with the store, which is pushed from the hook because
    // a store at the head of the program is presented without regard to
    // not_before
    const uint64_t start = env.cycle();
    std::vector<OpP> loads;
    for (uint64_t at : {start, start + 1}) {
      OpP load = env.core.load(0, x, SIZE_8, port);
      load->not_before = at;
      loads.push_back(load);
    }
    OpP store;

    // Loads after the store, timed from its acceptance
    env.per_cycle = [&](uint64_t c) {
      if (!store) {
        store = env.core.store(1, x, new_value);
        return;
      }
      if (!store->accepted || store->accept_cycle != c) return;
      for (uint64_t after : kAfter) {
        OpP load = env.core.load(0, x, SIZE_8, port);
        load->not_before = c + after;
        loads.push_back(load);
      }
    };
    env.run_until([&] { return store && store->accepted; }, 200, "the acceptance of thread 1's store");
    env.run(2);
    env.per_cycle = nullptr;
    if (!store || !store->accepted) break;
    for (const OpP& load : loads) env.wait(load);
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();

    // Old value up to the store's cycle, new value after it
    const uint64_t accepted = store->accept_cycle;
    bool next_cycle = false;
    for (const OpP& load : loads) {
      const bool ordered_after = load->accept_cycle > accepted;
      const uint64_t want = ordered_after ? new_value : old_value;
      next_cycle |= load->accept_cycle == accepted + 1;
      EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
             "round %d: load accepted %lld cycles after thread 1's store returned %s 0x%llx, 0x%llx expected", round,
             (long long)(load->accept_cycle - accepted), status_name(load->ld_rsp.status),
             (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
    }
    EXPECT(env, next_cycle, "round %d: no load was accepted in the cycle after thread 1's store", round);
    reached += next_cycle;
    if (Log::get().stopped()) break;
    OpP after = env.do_load(0, x);
    EXPECT(env, after->ld_rsp.status == LD_OK && after->ld_rsp.data == new_value,
           "round %d: load after the store returned %s 0x%llx, 0x%llx expected", round,
           status_name(after->ld_rsp.status), (unsigned long long)after->ld_rsp.data,
           (unsigned long long)new_value);
  }
  printf("pipe_sibling_store_forward: a load was accepted in the cycle after the store in %d of %d rounds\n", reached,
         kRounds);
}
