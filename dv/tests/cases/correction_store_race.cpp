// =============================================================================
// correction_store_race.cpp : corrected-word write-back against newer stores
// =============================================================================
#include <cstdio>
#include <string>

#include "case_tools.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80e40000ull;
constexpr int kWord = 3;
constexpr int kQuietLast = 12;
constexpr int kBusyLast = 24;
constexpr uint64_t kSettle = 40;
constexpr uint64_t kWait = 3000;

enum Kind { kSameThread, kSibling, kPartial, kBusySame, kBusySibling, kTrackedSame, kTrackedSibling };
const char* const kKindName[] = {"same thread",        "sibling",         "partial",          "busy bank, same thread",
                                 "busy bank, sibling", "tracked, same thread", "tracked, sibling"};

void fence(Env& env) {
  for (int t = 0; t < 2; ++t) {
    env.do_tx(t, OP_TXBEGIN);
    env.do_tx(t, OP_TXEND);
  }
  env.wait_idle();
}

// Dirty line with a single-bit error in the word, holding `value`
bool plant_error(Env& env, uint64_t addr, uint64_t value) {
  env.do_store(0, addr, value ^ 0xffff);
  fence(env);
  if (!arm(env, reg::kInjData, 1, 5, 5)) return false;
  env.do_store(0, addr, value);
  if (!injected(env)) return false;
  fence(env);
  return !Log::get().stopped();
}

// The word as memory holds it once the line is snooped out
uint64_t memory_word(Env& env, uint64_t addr) {
  env.home.send_snoop_to_l1(SNP_INV, line_of(addr), env.cycle());
  env.wait_idle(10000);
  return env.home.memory(line_of(addr)).word[(addr >> 3) & 7];
}

}  // namespace

// Word 3 of a dirty line holds a single-bit error. Thread 1 reads it on load
// port 0, so the corrected word is returned 4 cycles after acceptance and
// queued for its bank. A store to the same word is accepted a swept number of
// cycles after the load, by thread 1 or by thread 0, full or partial. In the
// busy variants thread 0 reads word 3 of another line of the same bank on
// both load ports in every cycle, which holds the write-back back for up to 9
// cycles. In the tracked variants the storing thread is in a transaction,
// which then commits, and in the first of them the load is its own tracked
// load. The write-back must never overwrite the store, so later loads and
// memory hold the store's value.
STV_TEST(correction_store_race) {
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  int round = 0;
  int corrected = 0;

  for (int kind : {kSameThread, kSibling, kPartial, kBusySame, kBusySibling, kTrackedSame, kTrackedSibling}) {
    const bool busy = kind == kBusySame || kind == kBusySibling;
    const bool tracked = kind == kTrackedSame || kind == kTrackedSibling;
    const int store_thread = kind == kSibling || kind == kBusySibling || kind == kTrackedSibling ? 0 : 1;
    const uint8_t mask = kind == kPartial ? 0x0f : 0xff;
    const int last = busy ? kBusyLast : kQuietLast;
    for (int delay = 0; delay <= last && !Log::get().stopped(); ++delay, ++round) {
      const uint64_t line = kBase + 4 * kLineBytes * uint64_t(round);
      const uint64_t addr = line + 8 * kWord;
      const uint64_t hot = line + 2 * kLineBytes + 8 * kWord;
      const uint64_t old_value = 0x0c0c000000000000ull | uint64_t(round) << 8;
      const uint64_t new_value = 0x5e5e000000000000ull | uint64_t(round) << 8 | 0x77;
      if (busy) env.do_load(0, hot);
      if (!plant_error(env, addr, old_value)) return;

      // Hammer the bank
      bool hammer = busy;
      env.core.stream = [&](int t, bool store) -> OpP {
        if (!hammer || store || t != 0) return nullptr;
        return env.core.load(0, hot);
      };
      if (busy) env.run(20);

      // Load with the error, then the store
      const uint32_t ce0 = read(env, reg::cnt_err(reg::kDataCe));
      if (tracked) env.do_tx(store_thread, OP_TXBEGIN);
      const uint64_t start = env.cycle() + 2;
      OpP load = env.core.load(1, addr, SIZE_8, 0);
      load->not_before = start;
      OpP store = env.core.store(store_thread, addr, new_value, mask);
      store->not_before = start + uint64_t(delay);
      env.run_until([&] { return load->done && store->done; }, kWait, "the load and the store");
      hammer = false;
      env.run_until([&] { return env.core.idle(0); }, kWait, "the loads on the bank");
      env.core.stream = nullptr;
      if (tracked) {
        OpP end = env.do_tx(store_thread, OP_TXEND);
        EXPECT(env, end->tx_rsp.status == TX_OK, "%s, delay %d: the storing transaction ended with cause %s",
               kKindName[kind], delay, cause_name(end->tx_rsp.cause));
      }
      fence(env);

      const uint64_t want = merge_bytes(old_value, new_value, mask);
      const int offset = int(store->accept_cycle) - int(load->accept_cycle);
      const bool fixed = load->done && load->done_cycle == load->accept_cycle + 4;
      corrected += fixed;
      EXPECT(env, load->ld_rsp.status == LD_OK, "%s, delay %d: the load of the word returned %s", kKindName[kind],
             delay, status_name(load->ld_rsp.status));

      // The store's value stays, now and after the write-back has had time
      OpP check = env.do_load(1, addr);
      env.run(kSettle);
      OpP late = env.do_load(0, addr);
      const uint32_t counted = read(env, reg::cnt_err(reg::kDataCe)) - ce0;
      const uint64_t held = memory_word(env, addr);
      if (env.opt.verbose || delay == 0)
        printf("correction_store_race: %s, store %d cycles after the load (answered in %llu cycles), DATA_CE +%u\n",
               kKindName[kind], offset, (unsigned long long)(load->done_cycle - load->accept_cycle), counted);
      EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == want,
             "%s, store %d cycles after the load: the next load returned %s 0x%llx, the store left 0x%llx",
             kKindName[kind], offset, status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data,
             (unsigned long long)want);
      EXPECT(env, late->ld_rsp.status == LD_OK && late->ld_rsp.data == want,
             "%s, store %d cycles after the load: a load %llu cycles later returned %s 0x%llx, the store left 0x%llx",
             kKindName[kind], offset, (unsigned long long)kSettle, status_name(late->ld_rsp.status),
             (unsigned long long)late->ld_rsp.data, (unsigned long long)want);
      EXPECT(env, held == want,
             "%s, store %d cycles after the load: memory holds 0x%llx for the word, the store left 0x%llx",
             kKindName[kind], offset, (unsigned long long)held, (unsigned long long)want);
    }
  }
  printf("correction_store_race: %d rounds, %d loads answered with the corrected word in 4 cycles\n", round,
         corrected);
  EXPECT(env, corrected * 2 >= round, "only %d of %d loads found the planted error", corrected, round);
}

// =============================================================================
// Stores to other words near the corrected word
// =============================================================================
// As above, but the store writes word 3 of another line of the same set,
// which sits in the same bank in another row, or word 3 of the line of the
// paired set, which has the same row index in the other bank of the word. A
// bank row holds one word, so no store here reaches the write-back's row.
// The store's word must hold its value, and the corrected word must still be
// written back: a later load of it is answered in 3 cycles and DATA_CE rises
// only for the first load.
STV_TEST(correction_neighbour_store) {
  constexpr uint64_t kNeighbourBase = 0x80ea0000ull;
  constexpr uint64_t kOtherWay = uint64_t(kSets) * kLineBytes;
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  int round = 0;
  for (int pair = 0; pair < 2; ++pair) {
    for (int delay = 0; delay <= kQuietLast && !Log::get().stopped(); ++delay, ++round) {
      const uint64_t line = kNeighbourBase + 4 * kLineBytes * uint64_t(round);
      const uint64_t addr = line + 8 * kWord;
      const uint64_t target = (pair ? line + kLineBytes : line + kOtherWay) + 8 * kWord;
      const uint64_t old_value = 0x0d0d000000000000ull | uint64_t(round) << 8;
      const uint64_t new_value = 0x6e6e000000000000ull | uint64_t(round) << 8 | 0x11;
      const char* what = pair ? "paired set" : "same bank, other way";
      env.do_store(1, target, 0x1234);
      if (!plant_error(env, addr, old_value)) return;

      const uint32_t ce0 = read(env, reg::cnt_err(reg::kDataCe));
      const uint64_t start = env.cycle() + 2;
      OpP load = env.core.load(1, addr, SIZE_8, 0);
      load->not_before = start;
      OpP store = env.core.store(delay & 1, target, new_value);
      store->not_before = start + uint64_t(delay);
      env.run_until([&] { return load->done && store->done; }, kWait, "the load and the store");
      fence(env);

      const int offset = int(store->accept_cycle) - int(load->accept_cycle);
      OpP again = env.do_load(1, addr, SIZE_8, 0);
      OpP other = env.do_load(0, target);
      const uint32_t counted = read(env, reg::cnt_err(reg::kDataCe)) - ce0;
      EXPECT(env, load->ld_rsp.status == LD_OK && load->done_cycle == load->accept_cycle + 4,
             "%s, store %d cycles after the load: the load of the planted error returned %s after %llu cycles", what,
             offset, status_name(load->ld_rsp.status), (unsigned long long)(load->done_cycle - load->accept_cycle));
      EXPECT(env, other->ld_rsp.status == LD_OK && other->ld_rsp.data == new_value,
             "%s, store %d cycles after the load: the stored word loaded %s 0x%llx, the store wrote 0x%llx", what,
             offset, status_name(other->ld_rsp.status), (unsigned long long)other->ld_rsp.data,
             (unsigned long long)new_value);
      EXPECT(env, again->ld_rsp.status == LD_OK && again->ld_rsp.data == old_value &&
                      again->done_cycle == again->accept_cycle + 3 && counted == 1,
             "%s, store %d cycles after the load: the corrected word was not written back (next load %s 0x%llx "
             "after %llu cycles, DATA_CE +%u)",
             what, offset, status_name(again->ld_rsp.status), (unsigned long long)again->ld_rsp.data,
             (unsigned long long)(again->done_cycle - again->accept_cycle), counted);
    }
  }
}

// =============================================================================
// Scrubber write-back against a store
// =============================================================================
// R (set 0) and X (set 1) are dirty with a single-bit error in word 3, so the
// scrubber reports R and then X through DATA_CE a fixed distance apart, which
// the first visit measures. In each later visit a full store of thread 0 or
// thread 1 to word 3 of X is accepted at a swept offset from X's predicted
// report, so that it meets the scrub read, the line lock and the write-back.
// The scrubber's corrected word must never overwrite the store.
STV_TEST(scrub_store_race) {
  constexpr uint64_t kScrubBase = 0x80ec0000ull;
  constexpr uint32_t kInterval = 2;
  constexpr uint64_t kSweepLimit = 40000;
  constexpr int kFirst = -4;
  constexpr int kLast = 16;
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  env.apb_write(reg::kScrubInterval, kInterval);
  env.apb_write(reg::kIrqEnable, reg::kIrqCe);

  const uint64_t r_word = kScrubBase + 8 * kWord;
  const uint64_t x_word = kScrubBase + kLineBytes + 8 * kWord;
  env.do_store(0, r_word, 0x1000);
  env.do_store(0, x_word, 0x3000);
  fence(env);

  bool last_irq = false;
  uint64_t rise = 0;
  uint64_t at_r = 0;
  int64_t distance = 0;
  int offset = 0;
  int thread = 0;
  uint64_t value = 0;
  OpP store;
  env.per_cycle = [&](uint64_t cycle) {
    const bool irq = env.out_.irq;
    if (irq && !last_irq && !rise) {
      rise = cycle;
      if (!at_r) {
        at_r = cycle;
        if (distance) {
          store = env.core.store(thread, x_word, value);
          store->not_before = uint64_t(int64_t(cycle) + distance + offset);
        }
      }
    }
    last_irq = irq;
  };
  auto clear = [&] {
    env.apb_write(reg::kIrqStatus, reg::kIrqCe);
    env.apb_write(reg::kErrStatus, 1);
    rise = 0;
  };
  uint64_t trial = 0;
  auto rearm = [&]() -> bool {
    env.apb_write(reg::kCtrl, 0);
    clear();
    const uint64_t planted = 0x5c00000000000000ull | (trial++ << 8);
    if (!plant_error(env, r_word, planted | 1) || !plant_error(env, x_word, planted)) return false;
    clear();
    at_r = 0;
    env.apb_write(reg::kCtrl, 1);
    return true;
  };
  auto visit = [&]() -> uint64_t {
    env.run_until([&] { return rise != 0; }, kSweepLimit, "the scrubber to report R");
    if (!rise) return 0;
    clear();
    env.run_until([&] { return rise != 0; }, 400, "the scrubber to report X");
    const uint64_t at_x = rise;
    clear();
    return at_x;
  };

  if (!rearm()) return;
  const uint64_t first_x = visit();
  if (!first_x) return;
  distance = int64_t(first_x) - int64_t(at_r);
  printf("scrub_store_race: X reported %lld cycles after R\n", (long long)distance);

  int reached = 0;
  for (int at = kFirst; at <= kLast && !Log::get().stopped(); ++at) {
    offset = at;
    thread = at & 1;
    value = 0x7a00000000000000ull | uint64_t(at + 100) << 8 | 0x5;
    store.reset();
    if (!rearm()) return;
    const uint64_t at_x = visit();
    if (!at_x) return;
    env.run_until([&] { return store && store->done; }, 400, "the store to X");
    if (!store || !store->done) return;
    env.apb_write(reg::kCtrl, 0);
    fence(env);
    const int64_t from_report = int64_t(store->accept_cycle) - int64_t(at_x);
    reached += at_x == at_r + uint64_t(distance);
    OpP check = env.do_load(1, x_word);
    env.run(kSettle);
    OpP late = env.do_load(0, x_word);
    if (env.opt.verbose)
      printf("scrub_store_race: store of thread %d accepted %lld cycles after X's report\n", thread,
             (long long)from_report);
    EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == value && late->ld_rsp.status == LD_OK &&
                    late->ld_rsp.data == value,
           "store of thread %d %lld cycles after X's scrub report: loads then returned %s 0x%llx and %s 0x%llx, the "
           "store wrote 0x%llx",
           thread, (long long)from_report, status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data,
           status_name(late->ld_rsp.status), (unsigned long long)late->ld_rsp.data, (unsigned long long)value);
  }
  env.per_cycle = nullptr;
  env.apb_write(reg::kCtrl, 0);
  printf("scrub_store_race: %d of %d visits reported X at the predicted distance\n", reached, kLast - kFirst + 1);
  EXPECT(env, reached * 2 > kLast - kFirst + 1, "only %d visits reported X at the predicted distance", reached);
}
