// =============================================================================
// retime_review_read_set.cpp : events in the cycles after a tracked load hit
// =============================================================================
#include <cstdio>

#include "pipe_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80e80000ull;
constexpr int kFirstOffset = -1;
constexpr int kLastOffset = 6;
constexpr uint64_t kSettle = 20;

uint64_t value_of(int kind, int offset) { return 0x6b00000000000000ull | uint64_t(kind) << 16 | uint64_t(offset + 8); }

// Installs the line in state E with a known word, outside any transaction
void prime(Env& env, uint64_t addr, uint64_t value) {
  env.do_store(0, addr, value);
  env.do_load(0, addr);
  env.wait_idle();
}

// Presents the tracked load and runs until its acceptance
OpP tracked_load(Env& env, uint64_t addr, int port = 0) {
  env.do_tx(0, OP_TXBEGIN);
  OpP load = env.core.load(0, addr, SIZE_8, port);
  load->not_before = env.cycle() + 3;
  env.run_until([&] { return load->accepted; }, 200, "the tracked load");
  return load;
}

}  // namespace

// =============================================================================
// Snoop in the cycles after a tracked load hit
// =============================================================================
// Thread 0 holds a line, begins a transaction and loads a word of it on
// port 0 or port 1, which hits. The home node sends SNP_INV of the line a
// swept -1 to 6 cycles after the load's acceptance, and TXEND is sent once
// the snoop is answered. A load that hit read the line before the snoop
// invalidated it, so the transaction must abort. A load that was answered
// after a new read of the line may commit.
STV_TEST(retime_review_read_set_snoop) {
  bring_up(env);
  PortWatch watch(env);
  int round = 0;

  for (int round_offset = 0; round_offset < 2 * (kLastOffset - kFirstOffset + 1) && !Log::get().stopped();
       ++round_offset) {
    const int port = round_offset & 1;
    const int offset = kFirstOffset + round_offset / 2;
    const uint64_t addr = kBase + kLineBytes * uint64_t(round++) + 16;
    const uint64_t line = line_of(addr);
    prime(env, addr, value_of(0, offset));

    const uint64_t start = env.cycle();
    OpP load = tracked_load(env, addr, port);
    bool snooped = false;
    env.run_until(
        [&] {
          if (!snooped && int64_t(env.cycle()) >= int64_t(load->accept_cycle) + offset) {
            env.home.send_snoop_to_l1(SNP_INV, line, env.cycle());
            snooped = true;
          }
          return snooped && load->done && watch.snoop(line).answered != 0;
        },
        4000, "the load and the snoop");
    OpP end = env.do_tx(0, OP_TXEND);
    env.wait_idle();

    const bool hit = watch.reads(line, start) == 0;
    if (env.opt.verbose || offset == 0)
      printf("retime_review_read_set_snoop: port %d, snoop %d cycles after the load: load %s in %llu cycles (%s), "
             "%s\n",
             port, offset, status_name(load->ld_rsp.status),
             (unsigned long long)(load->done_cycle - load->accept_cycle), hit ? "hit" : "read again",
             end->tx_rsp.status == TX_OK ? "committed" : "aborted");
    EXPECT(env, !(hit && load->ld_rsp.status == LD_OK && end->tx_rsp.status == TX_OK),
           "SNP_INV %d cycles after a tracked load hit on port %d: the transaction committed although the line it "
           "read was invalidated before TXEND",
           offset, port);
    env.run(kSettle);
  }
}

// =============================================================================
// Sibling store in the cycles after a tracked load hit
// =============================================================================
// As above, but thread 1 stores a new value to the loaded word outside any
// transaction a swept -1 to 6 cycles after the load's acceptance. TXEND is
// sent once the store has been performed. A tracked load that returned the
// old value was overwritten before the commit, so the transaction must
// abort. A load that returned the new value may commit.
STV_TEST(retime_review_read_set_store) {
  bring_up(env);
  int round = 0;

  for (int offset = kFirstOffset; offset <= kLastOffset && !Log::get().stopped(); ++offset) {
    const uint64_t addr = kBase + 0x4000 + kLineBytes * uint64_t(round++) + 24;
    const uint64_t old_value = value_of(1, offset);
    const uint64_t new_value = value_of(2, offset);
    prime(env, addr, old_value);

    OpP load = tracked_load(env, addr);
    OpP store = env.core.store(1, addr, new_value);
    store->not_before = uint64_t(int64_t(load->accept_cycle) + offset);
    env.wait(load, 2000);
    env.wait(store, 2000);
    env.wait_idle();
    env.run(kSettle);
    OpP end = env.do_tx(0, OP_TXEND);
    env.wait_idle();

    if (env.opt.verbose || offset == 0)
      printf("retime_review_read_set_store: store %d cycles after the load: load %s 0x%llx, %s\n",
             int(int64_t(store->accept_cycle) - int64_t(load->accept_cycle)), status_name(load->ld_rsp.status),
             (unsigned long long)load->ld_rsp.data, end->tx_rsp.status == TX_OK ? "committed" : "aborted");
    EXPECT(env, !(load->ld_rsp.status == LD_OK && load->ld_rsp.data == old_value && end->tx_rsp.status == TX_OK),
           "store %d cycles after a tracked load hit: the transaction committed with the old value 0x%llx although "
           "thread 1 wrote 0x%llx before TXEND",
           offset, (unsigned long long)old_value, (unsigned long long)new_value);
    OpP check = env.do_load(0, addr);
    EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == new_value,
           "store %d cycles after a tracked load hit: the word loads %s 0x%llx, 0x%llx stored", offset,
           status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data,
           (unsigned long long)new_value);
  }
}

// =============================================================================
// Commit in the cycles after a tracked load hit
// =============================================================================
// Thread 0 loads a word of a held line in a transaction and sends TXEND a
// swept 0 to 6 cycles after the load's acceptance, so that the R-bit update
// of the load meets the commit. The transaction must commit. A new
// transaction of thread 0 then reads another line, and SNP_INV of the first
// line is answered before its TXEND. The first line is not in the new read
// set, so the new transaction must commit too.
STV_TEST(retime_review_read_set_commit) {
  bring_up(env);
  PortWatch watch(env);
  int round = 0;

  for (int offset = 0; offset <= kLastOffset && !Log::get().stopped(); ++offset) {
    const uint64_t addr = kBase + 0x8000 + kLineBytes * uint64_t(2 * round) + 8;
    const uint64_t other = addr + kLineBytes;
    const uint64_t line = line_of(addr);
    ++round;
    prime(env, addr, value_of(3, offset));
    prime(env, other, value_of(4, offset));

    OpP load = tracked_load(env, addr);
    OpP end = env.core.txop(0, OP_TXEND);
    end->not_before = load->accept_cycle + uint64_t(offset);
    env.wait(load, 2000);
    env.wait(end, 2000);
    env.wait_idle();

    env.do_tx(0, OP_TXBEGIN);
    OpP next = env.do_load(0, other);
    env.home.send_snoop_to_l1(SNP_INV, line, env.cycle());
    env.run_until([&] { return watch.snoop(line).answered != 0; }, 2000, "the snoop of the first line");
    OpP next_end = env.do_tx(0, OP_TXEND);
    env.wait_idle();

    if (env.opt.verbose || offset == 0)
      printf("retime_review_read_set_commit: TXEND %d cycles after the load: first %s, second %s\n",
             int(int64_t(end->accept_cycle) - int64_t(load->accept_cycle)),
             end->tx_rsp.status == TX_OK ? "committed" : "aborted",
             next_end->tx_rsp.status == TX_OK ? "committed" : "aborted");
    EXPECT(env, load->ld_rsp.status == LD_OK && end->tx_rsp.status == TX_OK,
           "TXEND %d cycles after a tracked load hit: load %s, transaction %s", offset,
           status_name(load->ld_rsp.status), end->tx_rsp.status == TX_OK ? "committed" : "aborted");
    EXPECT(env, next->ld_rsp.status == LD_OK && next_end->tx_rsp.status == TX_OK,
           "TXEND %d cycles after a tracked load hit: a later transaction that did not read the line was aborted "
           "by its snoop",
           offset);
    env.run(kSettle);
  }
}
