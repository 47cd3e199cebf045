// =============================================================================
// copy_blocks_install.cpp : installs beside a line held by a waiting copy
// =============================================================================
#include <vector>

#include "copy_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80600000ull;
constexpr int kLatency = 20;
constexpr int kFills = 2 * kWays;

// REQ in T+4, the home node latency, two RDAT beats, then the install: the
// victim request and answer, eight bank writes that take the banks from the
// loads after 8 cycles, and the state update
constexpr uint64_t kMissCycles = 4 + kLatency + 2 + 2 + 8 + 8 + 1;

// Every miss ahead of the load may run alone, and the load may wait for the
// first MSHR to free
constexpr uint64_t kBound = uint64_t(kFills + 1) * kMissCycles + kMissCycles;

void check_load(Env& env, const OpP& load, const char* what) {
  const uint64_t want = env.serial.committed(load->ld.addr);
  EXPECT(env, load->done && load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
         "%s of 0x%llx returned %s 0x%llx, 0x%llx expected", what, (unsigned long long)load->ld.addr,
         status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
}

}  // namespace

// Sixteen copies of thread 0 take every writeback entry and their RSP_COMP is
// held, so the copy for thread 1's tracked store to dirty Y waits for an
// entry. Thread 0 then reads the seven other lines of Y's set in a
// transaction, and sixteen of its loads miss into Y's set and one into a set
// of its own. Y's way is left out of the victim choice, so every fill is
// installed in another way and the lone load is answered while the
// writebacks are still held. Y then leaves first as its one WB_KEEP_EXCL,
// both threads commit, and memory ends with the committed image.
STV_TEST(copy_blocks_install) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;

  const uint64_t y = kBase + 0x800;
  const uint64_t other = kBase + 0xc00;
  const uint64_t tag = 0x4200;

  // Y dirty, then seven clean lines fill its set
  for (int word = 0; word < 2; ++word)
    env.do_store(0, y + 8 * uint64_t(word), 0x2200000000000000ull | tag | uint64_t(word));
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
  for (int k = 1; k < kWays; ++k) env.do_load(0, y + uint64_t(k) * kWayStride);
  env.wait_idle();
  const uint64_t from = env.cycle();

  // Writeback buffer full
  for (int k = 0; k < kWbEntries; ++k)
    env.do_store(0, kBase + kLineBytes * uint64_t(k), 0x1100000000000000ull | tag | uint64_t(k));
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
  hold_writebacks(env);
  env.do_tx(1, OP_TXBEGIN);
  env.do_tx(0, OP_TXBEGIN);
  for (int k = 0; k < kWbEntries; ++k)
    env.core.store(0, kBase + kLineBytes * uint64_t(k) + 8, 0x3300000000000000ull | tag | uint64_t(k));
  env.run_until([&] { return log.outstanding() == kWbEntries; }, 4000, "a full writeback buffer");
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "thread 0's sixteen copies ended with %d", end->tx_rsp.status);

  // Copy of Y waits
  OpP store = env.core.store(1, y, 0x5500000000000000ull | tag);
  env.run_until([&] { return store->accepted; }, 200, "the tracked store to Y");
  env.run(8);

  // Thread 0 reads the seven lines, so Y is the one way of its set without R
  // or W and comes first in the victim order whatever the PLRU holds
  env.do_tx(0, OP_TXBEGIN);
  for (int k = 1; k < kWays; ++k) {
    OpP hit = env.do_load(0, y + uint64_t(k) * kWayStride);
    check_load(env, hit, "a hit in Y's set");
  }

  // Fills into Y's set, then a miss into another set
  std::vector<OpP> fills;
  for (int k = kWays; k < kWays + kFills; ++k) fills.push_back(env.core.load(0, y + uint64_t(k) * kWayStride));
  OpP lone = env.core.load(0, other);
  env.run_until([&] { return lone->accepted; }, 200, "the load to another set");
  const uint64_t asked = lone->first_accept;
  env.run_until([&] { return lone->done || env.cycle() >= asked + kBound; }, kBound + 1,
                "the bound of the load to another set");
  const bool waiting = log.outstanding() == kWbEntries && log.of(line_of(y), from).empty();
  printf("copy_blocks_install: load to another set accepted in cycle %llu, %s %llu cycles later (bound %llu), "
         "copy %s\n",
         (unsigned long long)asked, lone->done ? "answered" : "not answered",
         (unsigned long long)((lone->done ? lone->done_cycle : env.cycle()) - asked), (unsigned long long)kBound,
         waiting ? "still waiting" : "no longer waiting");
  EXPECT(env, waiting, "Y's copy stopped waiting before the load to another set was judged");
  EXPECT(env, lone->done && lone->done_cycle <= asked + kBound,
         "the load to another set, accepted in cycle %llu, was not answered within %llu cycles",
         (unsigned long long)asked, (unsigned long long)kBound);
  if (lone->done) check_load(env, lone, "the load to another set");

  // Fills of Y's set complete beside Y
  env.run_until([&] { return all_done(fills); }, kBound, "the fills into Y's set");
  int early = 0;
  for (const OpP& fill : fills) early += fill->done;
  const bool still_waiting = log.outstanding() == kWbEntries && log.of(line_of(y), from).empty();
  printf("copy_blocks_install: %d of %d fills into Y's set answered while the copy %s\n", early, kFills,
         still_waiting ? "waited" : "no longer waited");
  EXPECT(env, early == kFills && still_waiting, "%d of %d fills into Y's set were answered while Y's copy waited",
         early, kFills);
  for (const OpP& fill : fills)
    if (fill->done) check_load(env, fill, "a fill into Y's set");

  // Release, then Y leaves once as its copy
  release_writebacks(env);
  env.run_until(
      [&] {
        const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
        return all_done(fills) && copy && copy->written != 0;
      },
      8000, "the fills and the data of Y's copy");
  if (const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from)) {
    for (int word = 0; word < kLineWords; ++word) {
      const uint64_t want = env.serial.committed(y + 8 * uint64_t(word));
      EXPECT(env, copy->data.word[word] == want, "Y's copy carried 0x%llx in word %d, 0x%llx committed",
             (unsigned long long)copy->data.word[word], word, (unsigned long long)want);
    }
  }

  // Both threads commit
  for (int thread : {0, 1}) {
    OpP commit = env.do_tx(thread, OP_TXEND);
    EXPECT(env, commit->tx_rsp.status == TX_OK, "thread %d ended with %d cause %s", thread, commit->tx_rsp.status,
           cause_name(commit->tx_rsp.cause));
  }
  env.wait_idle(10000);

  const std::vector<const WritebackLog::Entry*> sent = log.of(line_of(y), from);
  const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
  EXPECT(env, copy && !sent.empty() && sent.front() == copy,
         "Y's writebacks did not start with its WB_KEEP_EXCL (%zu writebacks, first op %d)", sent.size(),
         sent.empty() ? -1 : sent.front()->op);
  EXPECT(env, !log.overlapped(line_of(y), from), "two writebacks of Y in flight at once");

  // Committed image in memory
  env.home.send_snoop_to_l1(SNP_INV, line_of(y), env.cycle());
  env.wait_idle(10000);
  for (int word = 0; word < kLineWords; ++word) {
    const uint64_t want = env.serial.committed(y + 8 * uint64_t(word));
    const uint64_t got = env.home.memory(line_of(y)).word[word];
    EXPECT(env, got == want, "memory word %d of Y holds 0x%llx, 0x%llx expected", word, (unsigned long long)got,
           (unsigned long long)want);
  }
}
