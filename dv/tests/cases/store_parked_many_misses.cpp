// =============================================================================
// store_parked_many_misses.cpp : stores parked on many outstanding misses
// =============================================================================
#include <algorithm>
#include <set>
#include <vector>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x80170000ull;
constexpr int kBatches = 3;
constexpr int kLoadLines = 8;
constexpr int kStoreLines = 4;
}

// At a 128-cycle fabric latency both threads miss on new lines faster than
// the MSHRs are freed. Each batch of a thread loads 8 new lines and then
// stores two words into each of 4 other new lines, so the loads take every
// MSHR, later loads replay and the stores park on misses that cannot get an
// MSHR yet. Thread 0 runs plainly and thread 1 in one transaction. Every
// store must be performed, which the TXSTAT behind each thread's last store
// shows, and every stored word must then be read back.
//
// An MSHR is seen in use at the fabric port from its read request to its
// COMP_ACK. The run must reach all 16 ids in use at once while an accepted
// store has had no request for its line, which is the parked store this test
// is about. Without such a cycle the stores never met a full set of MSHRs.
STV_TEST(store_parked_many_misses) {
  bring_up(env);
  const int latency_min = env.home.config().latency_min;
  const int latency_max = env.home.config().latency_max;
  env.home.config().latency_min = 128;
  env.home.config().latency_max = 128;
  auto line_addr = [](int t, int i) { return kBase + uint64_t(t) * 0x8000 + kLineBytes * uint64_t(i); };
  auto store_word = [&](int t, int i, int w) { return line_addr(t, i) + 8 * uint64_t(w == 0 ? 0 : 1 + i % 7); };
  auto value_of = [](int t, int i, int w) {
    return 0x2400000000000000ull | (uint64_t(t) << 40) | (uint64_t(i) << 8) | uint64_t(w);
  };

  // Misses from both threads
  env.do_tx(1, OP_TXBEGIN);
  const uint64_t start = env.cycle();
  const uint64_t stalls0 = env.core.store_stalls, replays0 = env.core.loads_replayed;
  uint64_t not_ready = 0;
  PortWatch watch(env);
  std::vector<OpP> store_ops;

  // MSHR ids in use at the fabric port
  bool in_use[kMshrs] = {};
  int busy = 0;
  int most = 0;
  uint64_t full_cycles = 0;
  uint64_t full_parked = 0;
  std::set<uint64_t> asked;
  watch.each_cycle = [&](uint64_t) {
    not_ready += !env.out_.st_ready[0] + !env.out_.st_ready[1];
    const DutOutputs& out = env.out_;
    if (out.req_valid && !out.req.resend && out.req.id < kMshrs) {
      if (out.req.op <= REQ_UPGRADE) {
        busy += !in_use[out.req.id];
        in_use[out.req.id] = true;
        asked.insert(out.req.line);
      } else if (out.req.op == REQ_COMP_ACK) {
        busy -= in_use[out.req.id];
        in_use[out.req.id] = false;
      }
    }
    most = std::max(most, busy);
    if (busy < kMshrs) return;
    ++full_cycles;
    for (const OpP& op : store_ops)
      if (op->accepted && !asked.count(line_of(op->st.addr))) {
        ++full_parked;
        break;
      }
  };
  std::vector<int> stored[2];
  int next_line = 0;
  for (int batch = 0; batch < kBatches; ++batch) {
    for (int t = 0; t < 2; ++t) {
      for (int i = 0; i < kLoadLines; ++i) env.core.load(t, line_addr(t, next_line + i));
      for (int i = kLoadLines; i < kLoadLines + kStoreLines; ++i) {
        for (int w = 0; w < 2; ++w)
          store_ops.push_back(env.core.store(t, store_word(t, next_line + i, w), value_of(t, next_line + i, w)));
        stored[t].push_back(next_line + i);
      }
    }
    next_line += kLoadLines + kStoreLines;
  }
  const int stores = 2 * 2 * kBatches * kStoreLines;
  OpP stat[2] = {env.core.txop(0, OP_TXSTAT), env.core.txop(1, OP_TXSTAT)};
  env.run_until([&] { return stat[0]->done && stat[1]->done; }, 60000, "every parked store to be performed");
  const uint64_t took = env.cycle() - start;
  watch.each_cycle = nullptr;
  printf("store_parked_many_misses: %d stores to %d missing lines performed within %llu cycles, %llu store-port "
         "stalls, %llu thread-cycles with st_req_ready_o low, %llu load replays\n",
         stores, 2 * kBatches * kStoreLines, (unsigned long long)took,
         (unsigned long long)(env.core.store_stalls - stalls0), (unsigned long long)not_ready,
         (unsigned long long)(env.core.loads_replayed - replays0));
  printf("store_parked_many_misses: at most %d MSHR ids in use at once, all %d in %llu cycles, %llu of them with "
         "an accepted store whose line had no request\n",
         most, kMshrs, (unsigned long long)full_cycles, (unsigned long long)full_parked);
  printf("store_parked_many_misses: store pipe passes per store are not visible at the ports (a store has no "
         "response and its replays leave no handshake)\n");
  EXPECT(env, full_parked > 0,
         "no cycle had all %d MSHR ids in use while an accepted store waited without a request for its line (at "
         "most %d ids at once, %llu cycles with all in use)",
         kMshrs, most, (unsigned long long)full_cycles);

  // Read back
  OpP end = env.do_tx(1, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "thread 1 TXEND returned %d cause %s", end->tx_rsp.status,
         cause_name(end->tx_rsp.cause));
  env.home.config().latency_min = latency_min;
  env.home.config().latency_max = latency_max;
  for (int t = 0; t < 2; ++t)
    for (int i : stored[t])
      for (int w = 0; w < 2; ++w) {
        OpP load = env.do_load(1 - t, store_word(t, i, w));
        EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == value_of(t, i, w),
               "thread %d line %d word %d reads back %s 0x%llx, 0x%llx expected", t, i, w,
               status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data,
               (unsigned long long)value_of(t, i, w));
      }
  env.wait_idle();
}
