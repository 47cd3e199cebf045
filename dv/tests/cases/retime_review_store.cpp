// =============================================================================
// retime_review_store.cpp : loads and corrections against a posted store
// =============================================================================
#include <cstdio>

#include "case_tools.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80ec0000ull;
constexpr int kLastOffset = 8;
constexpr int kWord = 2;
constexpr int kCrowd = 6;

uint64_t value_of(int kind, int offset) { return 0x6c00000000000000ull | uint64_t(kind) << 16 | uint64_t(offset); }

void fence(Env& env) {
  for (int t = 0; t < 2; ++t) {
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();
}

}  // namespace

// =============================================================================
// Load of a word while a store write to it is posted
// =============================================================================
// Thread 0 holds a line in state E and stores a new value to one word of it.
// Starting with the store's acceptance, thread 1 loads the other words of
// the line on both ports for a few cycles, so that the store's bank write is
// displaced and posted. A swept 0 to 8 cycles after the store, thread 0
// loads the word on port 0 and thread 1 loads it on port 1. Thread 0 must
// see its own store, and every load is checked by the reference model, so
// thread 1 may see the old value only before the new one.
STV_TEST(retime_review_store_posted_load) {
  bring_up(env);
  int round = 0;

  for (int offset = 0; offset <= kLastOffset && !Log::get().stopped(); ++offset) {
    const uint64_t line = kBase + kLineBytes * uint64_t(round++);
    const uint64_t addr = line + 8 * kWord;
    const uint64_t old_value = value_of(1, offset);
    const uint64_t new_value = value_of(2, offset);
    env.do_store(0, addr, old_value);
    env.do_load(1, addr);
    env.wait_idle();

    const uint64_t start = env.cycle() + 3;
    OpP store = env.core.store(0, addr, new_value);
    store->not_before = start;
    for (int i = 0; i < kCrowd; ++i) {
      const int word = (kWord + 1 + i) % 8;
      OpP crowd = env.core.load(1, line + 8 * uint64_t(word), SIZE_8, i % 2);
      crowd->not_before = start;
    }
    OpP own = env.core.load(0, addr, SIZE_8, 0);
    own->not_before = start + uint64_t(offset);
    OpP sibling = env.core.load(1, addr, SIZE_8, 1);
    sibling->not_before = start + uint64_t(offset);
    env.wait(own, 2000);
    env.wait(sibling, 2000);
    env.wait_idle();

    if (env.opt.verbose || offset == 0)
      printf("retime_review_store_posted_load: loads %d cycles after the store: own %s 0x%llx, sibling %s 0x%llx\n",
             int(int64_t(own->accept_cycle) - int64_t(store->accept_cycle)), status_name(own->ld_rsp.status),
             (unsigned long long)own->ld_rsp.data, status_name(sibling->ld_rsp.status),
             (unsigned long long)sibling->ld_rsp.data);
    EXPECT(env, own->ld_rsp.status == LD_OK && own->ld_rsp.data == new_value,
           "load %d cycles after its own store: %s 0x%llx, 0x%llx stored", offset, status_name(own->ld_rsp.status),
           (unsigned long long)own->ld_rsp.data, (unsigned long long)new_value);
    OpP check = env.do_load(1, addr);
    EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == new_value,
           "round %d: a later load of the word returned %s 0x%llx, 0x%llx stored", round,
           status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data, (unsigned long long)new_value);
  }
}

// =============================================================================
// Corrected-word write-back against a posted store to its row
// =============================================================================
// A word of a dirty line holds a single-bit error. Thread 1 loads it, so its
// corrected word is written back, and thread 0 stores a new value to the
// word a swept 0 to 8 cycles after the load, crowded by loads of the other
// words of the line so that the store may be posted. The write-back must be
// cancelled by the store wherever the two meet, so every later load of the
// word returns the stored value, and the line snooped out to memory holds it.
STV_TEST(retime_review_store_posted_fix) {
  bring_up(env);
  int round = 0;

  for (int offset = 0; offset <= kLastOffset && !Log::get().stopped(); ++offset) {
    const uint64_t line = kBase + 0x8000 + kLineBytes * uint64_t(round++);
    const uint64_t addr = line + 8 * kWord;
    const uint64_t planted = value_of(3, offset);
    const uint64_t stored = value_of(4, offset);
    env.do_store(0, addr, planted ^ 0xff00);
    fence(env);
    if (!arm(env, reg::kInjData, 1, 9, 9)) return;
    env.do_store(0, addr, planted);
    if (!injected(env)) return;
    fence(env);

    const uint64_t start = env.cycle() + 3;
    OpP load = env.core.load(1, addr, SIZE_8, 0);
    load->not_before = start;
    OpP store = env.core.store(0, addr, stored);
    store->not_before = start + uint64_t(offset);
    for (int i = 0; i < kCrowd; ++i) {
      const int word = (kWord + 1 + i) % 8;
      OpP crowd = env.core.load(1, line + 8 * uint64_t(word), SIZE_8, 1);
      crowd->not_before = start + uint64_t(offset);
    }
    env.wait(load, 2000);
    env.wait(store, 2000);
    env.wait_idle();
    env.run(40);

    OpP check = env.do_load(1, addr);
    OpP late = env.do_load(0, addr, SIZE_8, 1);
    if (env.opt.verbose || offset == 0)
      printf("retime_review_store_posted_fix: store %d cycles after the load: load %s 0x%llx, word then 0x%llx\n",
             int(int64_t(store->accept_cycle) - int64_t(load->accept_cycle)), status_name(load->ld_rsp.status),
             (unsigned long long)load->ld_rsp.data, (unsigned long long)check->ld_rsp.data);
    EXPECT(env, load->ld_rsp.status == LD_OK && (load->ld_rsp.data == planted || load->ld_rsp.data == stored),
           "store %d cycles after the load: the corrected load returned %s 0x%llx", offset,
           status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data);
    EXPECT(env, check->ld_rsp.data == stored && late->ld_rsp.data == stored,
           "store %d cycles after the corrected load: the word loads 0x%llx and 0x%llx, 0x%llx stored", offset,
           (unsigned long long)check->ld_rsp.data, (unsigned long long)late->ld_rsp.data,
           (unsigned long long)stored);
    env.home.send_snoop_to_l1(SNP_INV, line_of(addr), env.cycle());
    env.wait_idle(10000);
    const LineData& held = env.home.memory(line_of(addr));
    EXPECT(env, held.poison == 0 && held.word[kWord] == stored,
           "store %d cycles after the corrected load: memory holds 0x%llx, 0x%llx stored", offset,
           (unsigned long long)held.word[kWord], (unsigned long long)stored);
  }
}
