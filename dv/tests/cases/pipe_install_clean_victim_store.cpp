// =============================================================================
// pipe_install_clean_victim_store.cpp : store to a clean victim during install
// =============================================================================
#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x80120000ull;
constexpr int kRounds = 25;
}  // namespace

// X is read once and so held clean and exclusive, and thread 1 reads the
// other seven lines of its set in a transaction, so X is the only way without
// R or W. Thread 1 then misses on a ninth line Y, whose install drops X
// without a read-out because X is clean. Thread 0 stores a full word of X
// 1 to 25 cycles after Y's last fill beat, one offset per round, so that one
// round puts the store's lookup in the cycle the victim is chosen. The store
// must be performed on X or parked and performed after X is fetched again.
// It is never lost, and never lands in Y's way.
STV_TEST(pipe_install_clean_victim_store) {
  bring_up(env);
  PortWatch watch(env);
  int parked = 0;
  for (int round = 0; round < kRounds && !Log::get().stopped(); ++round) {
    const uint64_t set_base = kBase + kLineBytes * uint64_t(round);
    auto way_line = [&](int i) { return set_base + kWayStride * uint64_t(i); };
    const uint64_t word = 8 * uint64_t(round % 8);
    const uint64_t x = way_line(0) + word;
    const uint64_t y = way_line(8) + word;
    const uint64_t x_value = 0x5c5c000000000000ull | uint64_t(round);

    // X clean and exclusive, the rest of the set read by thread 1
    const uint64_t start = env.cycle();
    env.do_load(0, x);
    EXPECT(env, watch.count(REQ_RD_SHARED, line_of(x), start) == 1 && watch.granted(line_of(x), start),
           "round %d: the first load of X was not a miss granted by the home node", round);
    env.do_tx(1, OP_TXBEGIN);
    for (int i = 1; i < 8; ++i) env.do_load(1, way_line(i));
    env.wait_idle();

    // Miss on Y, then the store to X under the install
    const uint64_t from = env.cycle();
    OpP x_store;
    OpP y_load = env.core.load(1, y);
    // The store is pushed in the cycle before it is due, because a store at
    // the head of the program is presented without regard to not_before
    watch.each_cycle = [&](uint64_t c) {
      const uint64_t granted = watch.granted(line_of(y), from);
      if (x_store || !granted || c < granted + uint64_t(round)) return;
      x_store = env.core.store(0, x, x_value);
    };
    env.wait(y_load);
    env.run_until([&] { return x_store != nullptr && x_store->accepted; }, 2000, "the store to X");
    if (!x_store) break;
    watch.each_cycle = nullptr;
    const uint64_t offset = x_store->accept_cycle - watch.granted(line_of(y), from);
    OpP end = env.do_tx(1, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_OK, "round %d: thread 1 TXEND returned %d cause %s", round,
           end->tx_rsp.status, cause_name(end->tx_rsp.cause));
    env.do_tx(0, OP_TXSTAT);
    env.wait_idle();
    parked += watch.count(REQ_RD_UNIQUE, line_of(x), from) > 0;

    // X and Y read back
    const uint64_t x_expected = env.serial.committed(x);
    const uint64_t y_expected = env.serial.committed(y);
    OpP x_load = env.do_load(0, x);
    OpP y_check = env.do_load(0, y);
    EXPECT(env, x_load->ld_rsp.status == LD_OK && x_load->ld_rsp.data == x_expected,
           "round %d: store to X accepted %llu cycles after Y's fill, X then read %s 0x%llx, 0x%llx expected", round,
           (unsigned long long)offset, status_name(x_load->ld_rsp.status), (unsigned long long)x_load->ld_rsp.data,
           (unsigned long long)x_expected);
    EXPECT(env, y_check->ld_rsp.status == LD_OK && y_check->ld_rsp.data == y_expected,
           "round %d: store to X accepted %llu cycles after Y's fill, Y then read %s 0x%llx, 0x%llx expected", round,
           (unsigned long long)offset, status_name(y_check->ld_rsp.status),
           (unsigned long long)y_check->ld_rsp.data, (unsigned long long)y_expected);

    // X reaches memory
    env.home.send_snoop_to_l1(SNP_INV, line_of(x), env.cycle());
    env.wait_idle();
    const uint64_t held = env.home.memory(line_of(x)).word[(x >> 3) & 7];
    EXPECT(env, held == x_expected, "round %d: memory holds 0x%llx for X, 0x%llx expected", round,
           (unsigned long long)held, (unsigned long long)x_expected);
  }
  printf("pipe_install_clean_victim_store: %d of %d stores fetched X again\n", parked, kRounds);
}
