// =============================================================================
// pipe_commit_victim_install.cpp : commit flash meeting a W-line eviction
// =============================================================================
#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x80130000ull;
}

// Thread 1 writes every way of a set in a transaction, so the install of a
// ninth line Y, missed by thread 0, must move one of thread 1's lines to the
// victim buffer. Thread 1's TXEND is accepted 0 to 12 cycles after Y's last
// fill beat, which puts the commit flash in each cycle of the install. The
// commit must succeed, and a read of each written line by another agent must
// then find thread 1's committed value, in the line, the victim buffer or
// memory.
STV_TEST(pipe_commit_victim_install) {
  bring_up(env);
  PortWatch watch(env);
  for (int round = 0; round < 13 && !Log::get().stopped(); ++round) {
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
    watch.each_cycle = [&](uint64_t c) {
      if (end || !watch.granted(line_of(y), from)) return;
      end = env.core.txop(1, OP_TXEND);
      end->not_before = c + 1 + uint64_t(round);
    };
    env.wait(y_load);
    env.run_until([&] { return end != nullptr; }, 2000, "the fill of Y");
    if (!end) break;
    env.wait(end);
    watch.each_cycle = nullptr;
    EXPECT(env, y_load->ld_rsp.status == LD_OK, "round %d: load of Y returned %s", round,
           status_name(y_load->ld_rsp.status));
    EXPECT(env, end->tx_rsp.status == TX_OK, "round %d: TXEND %llu cycles after Y's fill returned %d cause %s", round,
           (unsigned long long)(end->accept_cycle - watch.granted(line_of(y), from)), end->tx_rsp.status,
           cause_name(end->tx_rsp.cause));
    env.wait_idle();

    // Committed values behind each line
    for (int i = 0; i < kWays; ++i) {
      const uint64_t line = line_of(way_line(i));
      const uint64_t asked = env.cycle();
      const PortWatch::Snoop& s = watch.snoop(line);
      env.home.send_snoop_to_l1(SNP_INV, line, asked);
      env.wait_idle();
      if (s.sent >= asked && s.answer == SRSP_ACK_DATA)
        EXPECT(env, s.data.word[0] == value_of(i), "round %d: snoop data of way line %d holds 0x%llx, 0x%llx expected",
               round, i, (unsigned long long)s.data.word[0], (unsigned long long)value_of(i));
      uint64_t held = env.home.memory(line).word[0];
      EXPECT(env, held == value_of(i), "round %d: memory holds 0x%llx for way line %d, 0x%llx expected", round,
             (unsigned long long)held, i, (unsigned long long)value_of(i));
    }
  }
}
