// =============================================================================
// pipe_commit_victim_install.cpp : commit flash meeting a W-line eviction
// =============================================================================
#include <algorithm>
#include <map>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x80130000ull;
constexpr int kOffsets = 30;
constexpr int kRounds = 2 * kOffsets;
}  // namespace

// Thread 1 writes every way of a set in a transaction, so the install of a
// ninth line Y, missed by thread 0, must move one of thread 1's lines to the
// victim buffer. Thread 1's TXEND is accepted 1 to 30 cycles after Y's grant,
// each offset in two rounds, so the commit flash (the cycle before the TXEND
// response) passes over every cycle of the install. The commit must succeed,
// and every written line must keep its committed value after thread 1 runs
// and aborts another transaction, which frees any entry of its own still
// speculative.
STV_TEST(pipe_commit_victim_install) {
  bring_up(env);
  env.home.config().beat_swap = 0.0;
  PortWatch watch(env);
  std::map<long, int> install_spread;
  long flash_first = 0, flash_last = 0;

  for (int round = 0; round < kRounds && !Log::get().stopped(); ++round) {
    const uint64_t set_base = kBase + kLineBytes * uint64_t(round);
    auto way_line = [&](int i) { return set_base + kWayStride * uint64_t(i); };
    auto value_of = [&](int i) { return 0x0707000000000000ull | (uint64_t(round) << 8) | uint64_t(i); };
    const uint64_t y = way_line(kWays);

    // Every way written by thread 1
    env.do_tx(1, OP_TXBEGIN);
    for (int i = 0; i < kWays; ++i) env.do_store(1, way_line(i), value_of(i));
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    EXPECT(env, !env.ref.thread(1).doomed, "round %d: thread 1 aborted while it wrote the set", round);

    // Commit under the install of Y
    const uint64_t from = env.cycle();
    OpP end;
    OpP y_load = env.core.load(0, y);
    const int offset = 1 + round % kOffsets;

    // The TXEND is handed to the core in the cycle before it is due. A
    // store-port op with a later not_before can still be presented through
    // the core model's free store slot, so it is never queued early.
    watch.each_cycle = [&](uint64_t c) {
      const uint64_t grant = watch.granted(line_of(y), from);
      if (end || !grant || c + 1 < grant + uint64_t(offset)) return;
      end = env.core.txop(1, OP_TXEND);
    };
    env.wait(y_load);
    env.run_until([&] { return end != nullptr; }, 2000, "the grant of Y");
    if (!end) break;
    env.wait(end);
    env.run_until([&] { return watch.first(REQ_COMP_ACK, line_of(y), from) != 0; }, 2000, "the COMP_ACK of Y");
    watch.each_cycle = nullptr;

    const uint64_t grant = watch.granted(line_of(y), from);
    const long flash = long(end->done_cycle) - 1 - long(grant);
    const long ack = long(watch.first(REQ_COMP_ACK, line_of(y), from)) - long(grant);
    install_spread[ack]++;
    if (round == 0) flash_first = flash;
    flash_last = std::max(flash_last, flash);
    EXPECT(env, y_load->ld_rsp.status == LD_OK, "round %d: load of Y returned %s", round,
           status_name(y_load->ld_rsp.status));
    EXPECT(env, end->tx_rsp.status == TX_OK, "round %d: TXEND with its flash %ld cycles after Y's grant returned %d "
           "cause %s", round, flash, end->tx_rsp.status, cause_name(end->tx_rsp.cause));
    env.wait_idle();

    // Another transaction of thread 1, aborted
    env.do_tx(1, OP_TXBEGIN);
    env.do_load(1, way_line(0) + 8);
    env.do_tx(1, OP_TXABORT, false, uint8_t(round));
    env.wait_idle();

    // Committed values behind each line
    for (int i = 0; i < kWays; ++i) {
      const uint64_t line = line_of(way_line(i));
      const uint64_t want = env.serial.committed(way_line(i));
      const uint64_t asked = env.cycle();
      const PortWatch::Snoop& s = watch.snoop(line);
      env.home.send_snoop_to_l1(SNP_INV, line, asked);
      env.wait_idle();
      if (s.sent >= asked && s.answer == SRSP_ACK_DATA)
        EXPECT(env, s.data.word[0] == want, "round %d (flash %ld cycles after the grant): snoop data of way line %d "
               "holds 0x%llx, 0x%llx expected", round, flash, i, (unsigned long long)s.data.word[0],
               (unsigned long long)want);
      const uint64_t held = env.home.memory(line).word[0];
      EXPECT(env, held == want, "round %d (flash %ld cycles after the grant): memory holds 0x%llx for way line %d, "
             "0x%llx expected", round, flash, (unsigned long long)held, i, (unsigned long long)want);
    }
  }

  printf("pipe_commit_victim_install: flash from %ld to %ld cycles after Y's grant, COMP_ACK of Y", flash_first,
         flash_last);
  for (const auto& k : install_spread) printf(" %ld cycles after it in %d rounds,", k.first, k.second);
  printf(" of %d\n", kRounds);
}
