// =============================================================================
// pipe_victim_store_hit.cpp : owner store to its own victim buffer line
// =============================================================================
#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x80140000ull;
constexpr int kLines = 2 * kWays;
}

// Thread 1 writes 16 lines of one set in a transaction, so the 8 oldest move
// to the victim buffer, because the victim choice takes a W way only when no
// other way is left. Thread 1 then stores again to each of the first 8 lines,
// a full word in even lines and one byte in odd lines. No store may send a
// request for its line, and the transaction must commit its merged values.
STV_TEST(pipe_victim_store_hit) {
  bring_up(env);
  PortWatch watch(env);
  auto way_line = [](int i) { return kBase + kWayStride * uint64_t(i); };
  auto value_of = [](int i) { return 0x0808000000000000ull | uint64_t(i); };

  // Write set past the ways
  env.do_tx(1, OP_TXBEGIN);
  for (int i = 0; i < kLines; ++i) env.do_store(1, way_line(i), value_of(i));
  env.do_tx(1, OP_TXSTAT);
  env.wait_idle();
  EXPECT(env, !env.ref.thread(1).doomed, "thread 1 aborted while its lines moved to the victim buffer");

  // Stores to the moved lines
  const uint64_t from = env.cycle();
  for (int i = 0; i < kWays; ++i) {
    if (i & 1)
      env.do_store(1, way_line(i), 0x00000000000000a5ull << 8, 0x02);
    else
      env.do_store(1, way_line(i), 0x8181000000000000ull | uint64_t(i));
    env.do_tx(1, OP_TXSTAT);
  }
  env.wait_idle();
  for (int i = 0; i < kWays; ++i)
    EXPECT(env, watch.reads(line_of(way_line(i)), from) == 0,
           "the store to way line %d, written earlier in the transaction, sent %d requests", i,
           watch.reads(line_of(way_line(i)), from));

  // Merged values seen and committed
  for (int i = 0; i < kWays; ++i) {
    uint64_t want = (i & 1) ? ((value_of(i) & ~0xff00ull) | 0xa500ull) : (0x8181000000000000ull | uint64_t(i));
    OpP load = env.do_load(1, way_line(i));
    EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
           "way line %d reads %s 0x%llx in the transaction, 0x%llx expected", i, status_name(load->ld_rsp.status),
           (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
  }
  OpP end = env.do_tx(1, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "TXEND returned %d cause %s", end->tx_rsp.status,
         cause_name(end->tx_rsp.cause));
  env.wait_idle();
  for (int i = 0; i < kLines; ++i) {
    env.home.send_snoop_to_l1(SNP_INV, line_of(way_line(i)), env.cycle());
    env.wait_idle();
    uint64_t held = env.home.memory(line_of(way_line(i))).word[0];
    EXPECT(env, held == env.serial.committed(way_line(i)), "memory holds 0x%llx for way line %d, 0x%llx expected",
           (unsigned long long)held, i, (unsigned long long)env.serial.committed(way_line(i)));
  }
}
