// =============================================================================
// store_queue_forward.cpp : loads over stores still in the store queue
// =============================================================================
#include <map>

#include "case_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kLine = 0x800e1000ull;
constexpr uint64_t kMissBase = 0x800f0000ull;
constexpr uint64_t kReadLine = 0x800e2000ull;
constexpr uint64_t kInitial = 0x5100000000000000ull;
// No fill returns this soon after its miss is accepted
constexpr uint64_t kFillBound = 20;

// Committed image of the test line, word address to value
std::map<uint64_t, uint64_t> image;

uint64_t merge(uint64_t old_value, uint64_t value, uint8_t mask) {
  uint64_t out = old_value;
  for (int b = 0; b < 8; ++b) {
    if (mask & (1u << b)) {
      const uint64_t lane = uint64_t(0xff) << (8 * b);
      out = (out & ~lane) | (value & lane);
    }
  }
  return out;
}

uint64_t lanes(uint64_t word, uint64_t addr, int size) {
  const int bytes = 1 << size;
  const uint64_t shifted = word >> (8 * (addr & 7));
  return bytes == 8 ? shifted : shifted & ((uint64_t(1) << (8 * bytes)) - 1);
}

// A store to a line that is not cached parks on its miss and holds every
// later store of its thread in the queue until the fill
OpP park(Env& env, int thread, int index) {
  return env.core.store(thread, kMissBase + kLineBytes * uint64_t(index), 0x3300 + uint64_t(index));
}

bool accepted(Env& env, const OpP& op) {
  return env.run_until([&] { return op->accepted; }, 200, "the acceptance of a store");
}

// A load issued after every store before it was accepted
OpP load_after(Env& env, int thread, uint64_t addr, int size = SIZE_8) {
  OpP load = env.core.load(thread, addr, size);
  env.wait(load);
  return load;
}

void expect_value(Env& env, const char* step, const OpP& load, uint64_t word) {
  const uint64_t want = lanes(word, load->ld.addr, load->ld.size);
  EXPECT(env, load->done && load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
         "%s: load 0x%llx returned %s 0x%llx, 0x%llx expected", step, (unsigned long long)load->ld.addr,
         status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
}

void expect_forwarded(Env& env, const char* step, const OpP& load, uint64_t word) {
  expect_value(env, step, load, word);
  EXPECT(env, load->replays == 0 && load->done_cycle == load->accept_cycle + 3,
         "%s: load 0x%llx replayed %d times and returned %llu cycles after acceptance, a 3-cycle hit expected", step,
         (unsigned long long)load->ld.addr, load->replays,
         (unsigned long long)(load->done_cycle - load->accept_cycle));
}

void store_word(Env& env, int thread, uint64_t addr, uint64_t value, uint8_t mask = 0xff) {
  env.do_store(thread, addr, value, mask);
  image[addr] = merge(image[addr], value, mask);
}

}  // namespace

// Thread 0 holds the test line modified, and a store to an uncached line
// parks the stores behind it in the queue. Every load is checked by the
// reference model and against the image kept here.
STV_TEST(store_queue_forward) {
  bring_up(env);
  image.clear();
  for (int w = 0; w < 8; ++w) store_word(env, 0, kLine + 8 * uint64_t(w), kInitial | uint64_t(w));
  env.wait_idle();

  // Full-word store behind a miss
  {
    OpP parked = park(env, 0, 0);
    const uint64_t addr = kLine;
    OpP store = env.core.store(0, addr, 0x0a0a0a0a0a0a0a01ull);
    accepted(env, store);
    OpP load = load_after(env, 0, addr);
    expect_forwarded(env, "full word", load, 0x0a0a0a0a0a0a0a01ull);
    OpP half = load_after(env, 0, addr + 4, SIZE_4);
    expect_forwarded(env, "full word, upper half", half, 0x0a0a0a0a0a0a0a01ull);
    EXPECT(env, half->done_cycle < parked->accept_cycle + kFillBound,
           "the loads returned %llu cycles after the parked store, so its fill may have ended the park",
           (unsigned long long)(half->done_cycle - parked->accept_cycle));
    env.wait_idle();
    image[addr] = 0x0a0a0a0a0a0a0a01ull;
  }

  // Two stores to one word, the younger one wins
  {
    park(env, 0, 1);
    const uint64_t addr = kLine + 8;
    env.core.store(0, addr, 0x1111111111111111ull);
    OpP younger = env.core.store(0, addr, 0x2222222222222222ull);
    accepted(env, younger);
    OpP load = load_after(env, 0, addr);
    expect_forwarded(env, "two stores", load, 0x2222222222222222ull);
    env.wait_idle();
    image[addr] = 0x2222222222222222ull;
  }

  // Full store, then a partial store to the low half of the same word
  {
    park(env, 0, 2);
    const uint64_t addr = kLine + 16;
    env.core.store(0, addr, 0x3333333333333333ull);
    OpP partial = env.core.store(0, addr, 0x0000000044444444ull, 0x0f);
    accepted(env, partial);
    const uint64_t word = merge(0x3333333333333333ull, 0x0000000044444444ull, 0x0f);
    OpP low = load_after(env, 0, addr, SIZE_4);
    expect_forwarded(env, "partial over full, low half", low, word);
    OpP high = load_after(env, 0, addr + 4, SIZE_1);
    expect_forwarded(env, "partial over full, byte 4", high, word);
    OpP whole = load_after(env, 0, addr);
    expect_value(env, "partial over full, whole word", whole, word);
    EXPECT(env, whole->replays >= 1, "a load covered only in part by the youngest queued store returned no LD_REPLAY");
    env.wait_idle();
    image[addr] = word;
  }

  // Partial store over the committed word
  {
    park(env, 0, 3);
    const uint64_t addr = kLine + 24;
    OpP partial = env.core.store(0, addr, 0x5555555500000000ull, 0xf0);
    accepted(env, partial);
    const uint64_t word = merge(image[addr], 0x5555555500000000ull, 0xf0);
    OpP high = load_after(env, 0, addr + 4, SIZE_4);
    expect_forwarded(env, "partial, covered half", high, word);
    OpP whole = load_after(env, 0, addr);
    expect_value(env, "partial, whole word", whole, word);
    EXPECT(env, whole->replays >= 1, "a load over a partial queued store returned no LD_REPLAY");
    env.wait_idle();
    image[addr] = word;
  }

  // A queued store of thread 1 is not seen by thread 0
  {
    OpP parked = park(env, 1, 4);
    const uint64_t addr = kLine + 32;
    OpP store = env.core.store(1, addr, 0x6666666666666666ull);
    accepted(env, store);
    OpP sibling = load_after(env, 0, addr);
    const bool before_fill = sibling->done_cycle < parked->accept_cycle + kFillBound;
    if (before_fill) expect_value(env, "sibling store", sibling, image[addr]);
    OpP own = load_after(env, 1, addr);
    expect_forwarded(env, "sibling store, own thread", own, 0x6666666666666666ull);
    EXPECT(env, before_fill,
           "thread 0's load returned %llu cycles after thread 1's parked store, so its fill may have ended the park",
           (unsigned long long)(sibling->done_cycle - parked->accept_cycle));
    env.wait_idle();
    image[addr] = 0x6666666666666666ull;
  }

  // A tracked store that its transaction's abort drops from the queue
  {
    const uint64_t addr = kLine + 40;
    store_word(env, 0, addr, 0x7070707070707070ull);
    env.do_load(0, kReadLine);
    env.wait_idle();
    env.do_tx(0, OP_TXBEGIN);
    env.do_load(0, kReadLine);
    park(env, 0, 5);
    OpP store = env.core.store(0, addr, 0x7777777777777777ull);
    accepted(env, store);
    OpP load = load_after(env, 0, addr);
    expect_forwarded(env, "tracked store", load, 0x7777777777777777ull);
    env.do_store(1, kReadLine, 0x88);
    env.run(20);
    OpP end = env.do_tx(0, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_ABORTED,
           "TXEND answered %d, but thread 1's store to the read set should have aborted the transaction",
           end->tx_rsp.status);
    env.wait_idle();
    OpP after = env.do_load(0, addr);
    expect_value(env, "after the abort", after, image[addr]);
  }

  for (int w = 0; w < 8; ++w) {
    OpP load = env.do_load(0, kLine + 8 * uint64_t(w));
    expect_value(env, "final image", load, image[kLine + 8 * uint64_t(w)]);
  }
}
