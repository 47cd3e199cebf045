// =============================================================================
// pipe_sibling_store_forward.cpp : sibling plain store under a load train
// =============================================================================
#include <vector>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x800d0000ull;
}

// Thread 0 reads word X on one port in each of 12 cycles while thread 1's
// plain store to X is accepted in the fifth, so one load of the train is in
// its lookup while the store is written into the store data buffer. A load
// accepted after another load has returned the new value must return it too,
// because the store was performed by then.
STV_TEST(pipe_sibling_store_forward) {
  bring_up(env);
  int saw_new = 0;
  for (int round = 0; round < 16 && !Log::get().stopped(); ++round) {
    const uint64_t x = kBase + kLineBytes * uint64_t(round) + 8 * uint64_t(round % 8);
    const int port = round & 1;
    const uint64_t old_value = 0x1100000000000000ull | uint64_t(round);
    const uint64_t new_value = 0x7700000000000000ull | uint64_t(round);
    env.do_store(1, x, old_value);
    env.do_load(0, x);
    env.wait_idle();

    // Train and store
    const uint64_t start = env.cycle() + 2;
    std::vector<OpP> train;
    for (int k = 0; k < 12; ++k) {
      OpP load = env.core.load(0, x, SIZE_8, port);
      load->not_before = start + uint64_t(k);
      train.push_back(load);
    }
    OpP store = env.core.store(1, x, new_value);
    store->not_before = start + 4;
    for (const OpP& load : train) env.wait(load);
    env.wait_idle();

    // Once seen, never lost
    uint64_t seen_at = 0;
    for (const OpP& load : train) {
      if (load->ld_rsp.status != LD_OK) continue;
      bool fresh = load->ld_rsp.data == new_value;
      EXPECT(env, fresh || load->ld_rsp.data == old_value, "round %d: load accepted in cycle %llu returned 0x%llx",
             round, (unsigned long long)load->accept_cycle, (unsigned long long)load->ld_rsp.data);
      EXPECT(env, fresh || !seen_at || load->accept_cycle <= seen_at,
             "round %d: load accepted in cycle %llu returned the old value after a load answered in cycle %llu had "
             "returned the store's (store accepted in cycle %llu)",
             round, (unsigned long long)load->accept_cycle, (unsigned long long)seen_at,
             (unsigned long long)store->accept_cycle);
      if (fresh && !seen_at) seen_at = load->done_cycle;
    }
    saw_new += seen_at != 0;
    OpP after = env.do_load(0, x);
    EXPECT(env, after->ld_rsp.status == LD_OK && after->ld_rsp.data == new_value,
           "round %d: load after the store returned %s 0x%llx, 0x%llx expected", round,
           status_name(after->ld_rsp.status), (unsigned long long)after->ld_rsp.data,
           (unsigned long long)new_value);
  }
  printf("pipe_sibling_store_forward: the store's value reached a train load in %d of 16 rounds\n", saw_new);
}
