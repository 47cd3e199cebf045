// =============================================================================
// pipe_install_victim_load.cpp : load of the victim line during an install
// =============================================================================
#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x800e0000ull;
}

// In each round thread 1 reads seven lines of a set in a transaction, so the
// eighth line X, dirty from a plain store, is the only way without R or W.
// Thread 1 then misses on a ninth line Y, whose install must evict X. Thread
// 0 loads X at an offset of 0 to 15 cycles after Y's last fill beat, which
// puts the load's lookup in each cycle of the install. The load must return
// the value of X whether it hits before the eviction or misses after it.
STV_TEST(pipe_install_victim_load) {
  bring_up(env);
  PortWatch watch(env);
  for (int round = 0; round < 16 && !Log::get().stopped(); ++round) {
    const uint64_t set_base = kBase + kLineBytes * uint64_t(round);
    auto way_line = [&](int i) { return set_base + kWayStride * uint64_t(i); };
    const uint64_t x = way_line(0) + 8 * uint64_t(round % 8);
    const uint64_t y = way_line(8);
    const uint64_t x_value = 0x0e0e000000000000ull | uint64_t(round);

    // X dirty, the rest of the set read by thread 1
    env.do_store(0, x, x_value);
    env.do_tx(0, OP_TXSTAT);
    env.do_tx(1, OP_TXBEGIN);
    for (int i = 1; i < 8; ++i) env.do_load(1, way_line(i));
    env.wait_idle();

    // Miss on Y, then X under the install
    const uint64_t from = env.cycle();
    OpP x_load;
    OpP y_load = env.core.load(1, y);
    watch.each_cycle = [&](uint64_t c) {
      if (x_load || !watch.granted(line_of(y), from)) return;
      x_load = env.core.load(0, x, SIZE_8, round & 1);
      x_load->not_before = c + 1 + uint64_t(round);
    };
    env.wait(y_load);
    env.run_until([&] { return x_load != nullptr; }, 2000, "the fill of Y");
    if (!x_load) break;
    env.wait(x_load);
    watch.each_cycle = nullptr;

    EXPECT(env, y_load->ld_rsp.status == LD_OK, "round %d: load of Y returned %s", round,
           status_name(y_load->ld_rsp.status));
    EXPECT(env, x_load->ld_rsp.status == LD_OK && x_load->ld_rsp.data == x_value,
           "round %d: load of X accepted %llu cycles after Y's fill returned %s 0x%llx, 0x%llx expected", round,
           (unsigned long long)(x_load->accept_cycle - watch.granted(line_of(y), from)),
           status_name(x_load->ld_rsp.status), (unsigned long long)x_load->ld_rsp.data,
           (unsigned long long)x_value);
    OpP end = env.do_tx(1, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_OK, "round %d: thread 1 TXEND returned %d cause %s", round,
           end->tx_rsp.status, cause_name(end->tx_rsp.cause));

    // X reaches memory
    env.home.send_snoop_to_l1(SNP_INV, line_of(x), env.cycle());
    env.wait_idle();
    uint64_t held = env.home.memory(line_of(x)).word[(x >> 3) & 7];
    EXPECT(env, held == x_value, "round %d: memory holds 0x%llx for X, 0x%llx expected", round,
           (unsigned long long)held, (unsigned long long)x_value);
  }
}
