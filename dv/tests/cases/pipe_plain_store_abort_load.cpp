// =============================================================================
// pipe_plain_store_abort_load.cpp : load right behind a plain store's abort
// =============================================================================
#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {
constexpr uint64_t kBase = 0x80110000ull;
}

// Thread 1 has a performed transactional store to word 0 of X, drained into
// its bank. Thread 0's plain store to X requests thread 1's abort, and thread
// 0 loads word 0 in one of the six cycles that follow, before, in or after
// the abort flash. In even rounds the plain store writes word 1, so the load
// must return the pre-transaction word 0. In odd rounds it writes word 0, so
// the load must return thread 0's own value. Thread 1's speculative value is
// never returned, and thread 1 ends aborted with CONFLICT_SIB. The flash is
// in the cycle of thread 1's abort note, and one even round must put the
// load's lookup in it, where only the doomed sibling's W bits stop it.
STV_TEST(pipe_plain_store_abort_load) {
  bring_up(env);
  int replays = 0;
  bool met_flash = false;
  uint64_t note_cycle = 0;
  for (int round = 0; round < 12 && !Log::get().stopped(); ++round) {
    const uint64_t x = kBase + kLineBytes * uint64_t(round);
    const uint64_t before = 0x4040000000000000ull | uint64_t(round);
    const uint64_t speculative = 0x5bad000000000000ull | uint64_t(round);
    const uint64_t plain = 0x6060000000000000ull | uint64_t(round);
    const bool same_word = round & 1;
    env.do_store(0, x, before);
    env.do_tx(0, OP_TXSTAT);

    // Speculative word 0
    env.do_tx(1, OP_TXBEGIN);
    env.do_store(1, x, speculative);
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();

    // Plain store, then the load timed from its acceptance
    note_cycle = 0;
    OpP store = env.core.store(0, same_word ? x : x + 8, plain);
    OpP load;
    const int port = round % 4 < 2 ? 0 : 1;
    const uint64_t offset = 1 + uint64_t(round / 2);
    env.per_cycle = [&](uint64_t c) {
      if (env.out_.abort_valid[1] && !note_cycle) note_cycle = c;
      if (load || !store->accepted) return;
      load = env.core.load(0, x, SIZE_8, port);
      load->not_before = store->accept_cycle + offset;
    };
    env.run_until([&] { return load != nullptr; }, 200, "the plain store of thread 0");
    if (!load) {
      env.per_cycle = nullptr;
      break;
    }
    env.wait(load);
    replays += load->replays;
    const uint64_t want = same_word ? plain : before;
    EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
           "round %d: load %llu cycles after the plain store returned %s 0x%llx, 0x%llx expected", round,
           (unsigned long long)(load->first_accept - store->accept_cycle), status_name(load->ld_rsp.status),
           (unsigned long long)load->ld_rsp.data, (unsigned long long)want);

    env.run_until([&] { return env.ref.thread(1).doomed && note_cycle; }, 2000, "the abort of thread 1");
    env.per_cycle = nullptr;
    if (!same_word && note_cycle && load->first_accept + 1 == note_cycle) met_flash = true;
    OpP end = env.do_tx(1, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.cause == CAUSE_CONFLICT_SIB,
           "round %d: thread 1 TXEND returned %d cause %s, ABORTED with CONFLICT_SIB expected", round,
           end->tx_rsp.status, cause_name(end->tx_rsp.cause));
    env.wait_idle();
  }
  EXPECT(env, met_flash, "no load of the pre-transaction word was accepted in the cycle before thread 1's abort note");
  printf("pipe_plain_store_abort_load: %d replays of the loads behind the plain store, flash cycle %s\n", replays,
         met_flash ? "met" : "missed");
}
