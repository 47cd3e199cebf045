// =============================================================================
// copy_wait_guard.cpp : guards for stores waiting on a clean copy
// =============================================================================
#include <cstdio>
#include <string>
#include <vector>

#include "copy_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80f00000ull;
constexpr int kDelays[] = {0, 1, 2, 3, 4, 5, 6, 8, 10, 12, 16, 24, 32};
constexpr uint64_t kHeld = 60;

// Every word of the line dirty with committed data
void make_dirty(Env& env, uint64_t line, uint64_t tag) {
  for (int w = 0; w < kLineWords; ++w)
    env.do_store(0, line + 8 * uint64_t(w), 0x2200000000000000ull | tag | uint64_t(w));
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
}

std::string label(const char* what, int delay) { return std::string(what) + ", delay " + std::to_string(delay); }

// Every word of some data against the serial image as it stands
void check_committed(Env& env, const LineData& data, uint8_t skip, uint64_t line, const std::string& what) {
  for (int w = 0; w < kLineWords; ++w) {
    if (skip & (1u << w)) continue;
    const uint64_t want = env.serial.committed(line + 8 * uint64_t(w));
    EXPECT(env, data.word[w] == want, "%s: word %d of line 0x%llx is 0x%llx, 0x%llx committed%s", what.c_str(), w,
           (unsigned long long)line, (unsigned long long)data.word[w], (unsigned long long)want,
           env.serial.is_speculative(data.word[w]) ? " (a speculative value)" : "");
  }
}

// Eight other lines of the set are loaded, so the line is evicted, and a
// snoop then takes whatever is left. Memory must hold the committed line.
void evict_and_check(Env& env, uint64_t line, const std::string& what) {
  for (int k = 1; k <= kWays; ++k) env.core.load(0, line + kWayStride * uint64_t(k));
  env.wait_idle(20000);
  env.home.send_snoop_to_l1(SNP_INV, line_of(line), env.cycle());
  env.wait_idle(10000);
  const LineData& held = env.home.memory(line_of(line));
  EXPECT(env, held.poison == 0, "%s: memory of line 0x%llx holds poison mask 0x%02x", what.c_str(),
         (unsigned long long)line, held.poison);
  check_committed(env, held, 0, line, what + ", memory after the eviction");
}

// The line's writebacks from a cycle on carry committed data only
void check_writebacks(Env& env, const WritebackLog& log, uint64_t line, uint64_t from, const std::string& what) {
  for (const WritebackLog::Entry* e : log.of(line_of(line), from))
    if (e->beats == 2) check_committed(env, e->data, e->data.poison, line, what + ", " + req_name(e->op));
}

}  // namespace

// =============================================================================
// Abort before the copy completes
// =============================================================================
// Dirty Y gets a tracked store of thread 1, which needs a clean copy, with
// every writeback RSP_COMP held for a while. Thread 1 is aborted a swept
// number of cycles after the store, by a snoop of line Z that it has read or
// by a store of thread 0 to Z. The pre-transaction image must remain: loads of
// Y find the committed data, and after Y is evicted memory holds it.
STV_TEST(copy_guard_abort_evict) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  int round = 0;
  for (int by_snoop : {1, 0}) {
    for (int delay : kDelays) {
      if (Log::get().stopped()) break;
      const uint64_t y = kBase + 2 * kLineBytes * uint64_t(round);
      const uint64_t z = y + kLineBytes;
      const std::string what = label(by_snoop ? "snoop abort" : "sibling store abort", delay);
      make_dirty(env, y, uint64_t(round) << 8);
      const uint64_t from = env.cycle();

      hold_writebacks(env);
      env.do_tx(1, OP_TXBEGIN);
      env.do_load(1, z);
      OpP store = env.core.store(1, y, 0x5500000000000000ull | uint64_t(round));
      env.run_until([&] { return store->accepted; }, 200, "the tracked store to Y");
      env.run(uint64_t(delay));
      if (by_snoop)
        env.home.send_snoop_to_l1(SNP_INV, line_of(z), env.cycle());
      else
        env.core.store(0, z, 0x6600000000000000ull | uint64_t(round));
      env.run_until([&] { return env.ref.thread(1).doomed; }, 400, "the abort of thread 1");
      OpP abort = env.core.txop(1, OP_TXABORT);
      env.run(kHeld);
      release_writebacks(env);
      env.wait(abort, 4000);
      env.wait_idle(10000);

      for (int w = 0; w < kLineWords; ++w) {
        OpP load = env.do_load(w & 1, y + 8 * uint64_t(w));
        const uint64_t want = env.serial.committed(y + 8 * uint64_t(w));
        EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
               "%s: word %d of Y loaded %s 0x%llx, 0x%llx committed", what.c_str(), w,
               status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
      }
      check_writebacks(env, log, y, from, what);
      evict_and_check(env, y, what);
      ++round;
    }
  }
}

// =============================================================================
// Commit after the copy
// =============================================================================
// Thread 1's transaction stores to words 0 and 5 of dirty Y, the second store
// a swept number of cycles after the first, and commits. The copy must carry
// the pre-transaction line, and after an eviction memory must hold the
// committed line with both new words.
STV_TEST(copy_guard_commit) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  int round = 0;
  for (int held : {0, 1}) {
    for (int delay : kDelays) {
      if (Log::get().stopped()) break;
      const uint64_t y = kBase + 0x10000 + kLineBytes * uint64_t(round);
      const std::string what = label(held ? "held RSP_COMP" : "prompt RSP_COMP", delay);
      const uint64_t first = 0x7100000000000000ull | uint64_t(round);
      const uint64_t second = 0x7500000000000000ull | uint64_t(round);
      make_dirty(env, y, uint64_t(round) << 8);
      LineData before;
      for (int w = 0; w < kLineWords; ++w) before.word[w] = env.serial.committed(y + 8 * uint64_t(w));
      const uint64_t from = env.cycle();

      if (held) hold_writebacks(env);
      env.do_tx(1, OP_TXBEGIN);
      OpP a = env.core.store(1, y, first);
      env.run_until([&] { return a->accepted; }, 200, "the first tracked store to Y");
      env.run(uint64_t(delay));
      env.core.store(1, y + 5 * 8, second);
      OpP end = env.core.txop(1, OP_TXEND);
      if (held) {
        env.run(kHeld);
        release_writebacks(env);
      }
      env.wait(end, 4000);
      EXPECT(env, end->done && end->tx_rsp.status == TX_OK, "%s: TXEND answered %s", what.c_str(),
             end->done ? (end->tx_rsp.status ? "ABORTED" : "OK") : "never");
      env.wait_idle(10000);

      const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
      EXPECT(env, copy && copy->beats == 2, "%s: no whole WB_KEEP_EXCL of Y was sent", what.c_str());
      if (copy)
        for (int w = 0; w < kLineWords; ++w)
          EXPECT(env, copy->data.word[w] == before.word[w],
                 "%s: the copy carried 0x%llx in word %d, the pre-transaction line holds 0x%llx", what.c_str(),
                 (unsigned long long)copy->data.word[w], w, (unsigned long long)before.word[w]);
      evict_and_check(env, y, what);
      const LineData& held_line = env.home.memory(line_of(y));
      EXPECT(env, held_line.word[0] == first && held_line.word[5] == second,
             "%s: memory holds 0x%llx and 0x%llx in words 0 and 5, the transaction wrote 0x%llx and 0x%llx",
             what.c_str(), (unsigned long long)held_line.word[0], (unsigned long long)held_line.word[5],
             (unsigned long long)first, (unsigned long long)second);
      ++round;
    }
  }
}

// =============================================================================
// Snoop of a line under copy
// =============================================================================
// Thread 1's tracked store to dirty Y needs a copy, and a snoop of Y arrives a
// swept number of cycles after the store. Whatever the copy has reached, the
// snoop's data and every writeback of Y carry committed words only.
STV_TEST(copy_guard_snoop) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  int round = 0;
  for (int op : {SNP_SHARED, SNP_INV}) {
    for (int held : {0, 1}) {
      for (int delay : kDelays) {
        if (Log::get().stopped()) break;
        const uint64_t y = kBase + 0x20000 + kLineBytes * uint64_t(round);
        const std::string what =
            label(op == SNP_INV ? (held ? "SNP_INV, held" : "SNP_INV") : (held ? "SNP_SHARED, held" : "SNP_SHARED"),
                  delay);
        make_dirty(env, y, uint64_t(round) << 8);
        LineData before;
        for (int w = 0; w < kLineWords; ++w) before.word[w] = env.serial.committed(y + 8 * uint64_t(w));
        const uint64_t from = env.cycle();

        if (held) hold_writebacks(env);
        env.do_tx(1, OP_TXBEGIN);
        OpP store = env.core.store(1, y, 0x5500000000000000ull | uint64_t(round));
        env.run_until([&] { return store->accepted; }, 200, "the tracked store to Y");
        env.run(uint64_t(delay));
        env.home.send_snoop_to_l1(op, line_of(y), env.cycle());
        env.run_until([&] {
          const PortWatch::Snoop& s = watch.snoop(line_of(y));
          return s.answered != 0 && (s.answer != SRSP_ACK_DATA || s.beats == 2);
        }, 2000, "the answer to the snoop of Y");
        const PortWatch::Snoop seen = watch.snoop(line_of(y));
        if (held) {
          env.run(kHeld);
          release_writebacks(env);
        }
        env.run_until([&] { return env.core.idle(1); }, 2000, "thread 1's store");
        env.do_tx(1, OP_TXEND);
        env.wait_idle(10000);

        if (seen.answer == SRSP_ACK_DATA)
          for (int w = 0; w < kLineWords; ++w)
            EXPECT(env, seen.data.word[w] == before.word[w],
                   "%s: the snoop's data carried 0x%llx in word %d, the committed line holds 0x%llx%s", what.c_str(),
                   (unsigned long long)seen.data.word[w], w, (unsigned long long)before.word[w],
                   env.serial.is_speculative(seen.data.word[w]) ? " (a speculative value)" : "");
        for (const WritebackLog::Entry* e : log.of(line_of(y), from))
          for (int w = 0; w < kLineWords && e->beats == 2; ++w)
            EXPECT(env, e->data.word[w] == before.word[w],
                   "%s: %s of Y carried 0x%llx in word %d, the committed line holds 0x%llx", what.c_str(),
                   req_name(e->op), (unsigned long long)e->data.word[w], w, (unsigned long long)before.word[w]);
        env.home.send_snoop_to_l1(SNP_INV, line_of(y), env.cycle());
        env.wait_idle(10000);
        check_committed(env, env.home.memory(line_of(y)), 0, y, what + ", memory at the end");
        ++round;
      }
    }
  }
}

// =============================================================================
// Second store during the copy
// =============================================================================
// Thread 1 stores to word 0 of dirty Y, which needs a copy, and to words 1 and
// 0 again a swept number of cycles later. No speculative word may travel in
// the copy. Thread 1 then aborts, and Y and memory keep the committed line.
STV_TEST(copy_guard_second_store) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  int round = 0;
  int copies = 0;
  for (int held : {0, 1}) {
    for (int delay : kDelays) {
      if (Log::get().stopped()) break;
      const uint64_t y = kBase + 0x30000 + kLineBytes * uint64_t(round);
      const std::string what = label(held ? "held RSP_COMP" : "prompt RSP_COMP", delay);
      make_dirty(env, y, uint64_t(round) << 8);
      LineData before;
      for (int w = 0; w < kLineWords; ++w) before.word[w] = env.serial.committed(y + 8 * uint64_t(w));
      const uint64_t from = env.cycle();

      if (held) hold_writebacks(env);
      env.do_tx(1, OP_TXBEGIN);
      OpP a = env.core.store(1, y, 0x8100000000000000ull | uint64_t(round));
      env.run_until([&] { return a->accepted; }, 200, "the first tracked store to Y");
      env.run(uint64_t(delay));
      env.core.store(1, y + 8, 0x8200000000000000ull | uint64_t(round));
      env.core.store(1, y, 0x8300000000000000ull | uint64_t(round));
      OpP stat = env.core.txop(1, OP_TXSTAT);
      env.run_until([&] { return stat->done; }, 2000, "thread 1's stores");
      if (held) {
        env.run(kHeld);
        release_writebacks(env);
      }
      env.do_tx(1, OP_TXABORT);
      env.wait_idle(10000);

      // An abort before the copy has read Y may cancel the copy, so a round
      // need not send one, but a copy that is sent is whole
      const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
      EXPECT(env, !copy || copy->beats == 2, "%s: the WB_KEEP_EXCL of Y was not whole", what.c_str());
      if (copy) ++copies;
      for (const WritebackLog::Entry* e : log.of(line_of(y), from))
        for (int w = 0; w < kLineWords && e->beats == 2; ++w)
          EXPECT(env, e->data.word[w] == before.word[w],
                 "%s: %s of Y carried 0x%llx in word %d, the pre-transaction line holds 0x%llx", what.c_str(),
                 req_name(e->op), (unsigned long long)e->data.word[w], w, (unsigned long long)before.word[w]);
      for (int w = 0; w < 2; ++w) {
        OpP load = env.do_load(0, y + 8 * uint64_t(w));
        EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == before.word[w],
               "%s: word %d of Y loaded %s 0x%llx after the abort, 0x%llx before the transaction", what.c_str(), w,
               status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data,
               (unsigned long long)before.word[w]);
      }
      evict_and_check(env, y, what);
      ++round;
    }
  }
  EXPECT(env, copies > 0, "no round sent a clean copy of Y, so no copy was checked");
}

// =============================================================================
// Sibling load of a line under copy
// =============================================================================
// Both threads are in transactions. Thread 1's tracked store to dirty Y needs
// a copy, and thread 0's tracked load of Y is accepted a swept number of
// cycles later. Whichever comes first, the two conflict: either the load
// aborts thread 1 or the store, once performed, aborts thread 0, both with
// CONFLICT_SIB. The load never returns the speculative value.
STV_TEST(copy_guard_sibling_load) {
  bring_up(env);
  int round = 0;
  int load_first = 0;
  int store_first = 0;
  for (int delay : kDelays) {
    if (Log::get().stopped()) break;
    const uint64_t y = kBase + 0x40000 + kLineBytes * uint64_t(round);
    const uint64_t value = 0x9100000000000000ull | uint64_t(round);
    const std::string what = label("sibling load", delay);
    make_dirty(env, y, uint64_t(round) << 8);
    const uint64_t before = env.serial.committed(y);

    env.do_tx(0, OP_TXBEGIN);
    env.do_tx(1, OP_TXBEGIN);
    OpP store = env.core.store(1, y, value);
    env.run_until([&] { return store->accepted; }, 200, "the tracked store to Y");
    env.run(uint64_t(delay));
    OpP load = env.core.load(0, y);
    env.run_until([&] { return load->done; }, 2000, "thread 0's load of Y");
    env.do_tx(1, OP_TXSTAT);
    env.run(40);
    OpP end0 = env.do_tx(0, OP_TXEND);
    OpP end1 = env.do_tx(1, OP_TXEND);
    env.wait_idle(10000);

    const bool t0 = end0->tx_rsp.status == TX_ABORTED && end0->tx_rsp.cause == CAUSE_CONFLICT_SIB;
    const bool t1 = end1->tx_rsp.status == TX_ABORTED && end1->tx_rsp.cause == CAUSE_CONFLICT_SIB;
    load_first += t0;
    store_first += t1;
    EXPECT(env, t0 || t1, "%s: neither thread aborted with CONFLICT_SIB (TXENDs %s %s and %s %s)", what.c_str(),
           end0->tx_rsp.status ? "ABORTED" : "OK", cause_name(end0->tx_rsp.cause),
           end1->tx_rsp.status ? "ABORTED" : "OK", cause_name(end1->tx_rsp.cause));
    EXPECT(env, load->ld_rsp.status != LD_OK || load->ld_rsp.data == before,
           "%s: thread 0's tracked load returned 0x%llx, the committed word is 0x%llx", what.c_str(),
           (unsigned long long)load->ld_rsp.data, (unsigned long long)before);
    ++round;
  }
  printf("copy_guard_sibling_load: %d rounds, thread 0 aborted in %d and thread 1 in %d\n", round, load_first,
         store_first);
}

// =============================================================================
// Reset during a copy
// =============================================================================
// Thread 1's tracked stores to words 0 and 1 of dirty Y wait on its clean copy,
// behind a held RSP_COMP, and thread 0's plain store to word 2 follows. The
// block is reset a swept number of cycles after the first store, and a load
// of Y and either a TXSTAT or a store to Y are presented in the first cycle
// after reset. Both must be accepted in that cycle, a TXSTAT must show an
// idle thread with no abort recorded, the load must return what memory holds,
// and nothing of Y may leave the L1 after the reset except through a new
// request.
STV_TEST(copy_guard_reset) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  int round = 0;
  for (int delay : {0, 2, 4, 8, 16, 40}) {
    if (Log::get().stopped()) break;
    const uint64_t y = kBase + 0x50000 + kLineBytes * uint64_t(round);
    const std::string what = label("reset", delay);
    make_dirty(env, y, uint64_t(round) << 8);

    hold_writebacks(env);
    env.do_tx(1, OP_TXBEGIN);
    OpP a = env.core.store(1, y, 0xa100000000000000ull | uint64_t(round));
    env.core.store(1, y + 8, 0xa200000000000000ull | uint64_t(round));
    env.core.store(0, y + 16, 0xa300000000000000ull | uint64_t(round));
    env.run_until([&] { return a->accepted; }, 200, "the tracked store to Y");
    env.run(uint64_t(delay));

    env.hold_reset(true);
    env.run(4);
    env.home.answer_rule = nullptr;
    env.hold_reset(false);
    const bool store_first = round & 1;
    const uint64_t value = 0xa400000000000000ull | uint64_t(round);
    OpP load = env.core.load(0, y + 8);
    OpP port = store_first ? env.core.store(1, y + 24, value) : env.core.txop(1, OP_TXSTAT);
    const uint64_t first = env.first_cycle_after_reset();
    env.run_until([&] { return load->done && port->done; }, 4000, "the accesses after reset");
    EXPECT(env, load->first_accept == first && port->first_accept == first,
           "%s: the load was accepted in cycle %llu and the %s in %llu, the first cycle after reset is %llu",
           what.c_str(), (unsigned long long)load->first_accept, op_name(port->st.op),
           (unsigned long long)port->first_accept, (unsigned long long)first);
    OpP stat = store_first ? env.do_tx(1, OP_TXSTAT) : port;
    if (store_first) {
      OpP stored = env.do_load(0, y + 24);
      EXPECT(env, stored->ld_rsp.status == LD_OK && stored->ld_rsp.data == value,
             "%s: the store of the first cycle after reset was followed by a load of %s 0x%llx, 0x%llx stored",
             what.c_str(), status_name(stored->ld_rsp.status), (unsigned long long)stored->ld_rsp.data,
             (unsigned long long)value);
    }
    EXPECT(env, stat->tx_rsp.status == TX_OK && stat->tx_rsp.depth == 0 && stat->tx_rsp.cause == CAUSE_NONE,
           "%s: TXSTAT after reset returned status %d depth %d cause %s", what.c_str(), stat->tx_rsp.status,
           stat->tx_rsp.depth, cause_name(stat->tx_rsp.cause));
    EXPECT(env, load->ld_rsp.status == LD_OK, "%s: the load after reset returned %s", what.c_str(),
           status_name(load->ld_rsp.status));
    env.wait_idle(10000);
    for (const WritebackLog::Entry* e : log.of(line_of(y), first))
      STV_FAIL(env.cycle(), "%s: %s of Y left in cycle %llu, after the reset", what.c_str(), req_name(e->op),
               (unsigned long long)e->sent);
    OpP again = env.do_load(1, y);
    EXPECT(env, again->ld_rsp.status == LD_OK, "%s: a second load of Y returned %s", what.c_str(),
           status_name(again->ld_rsp.status));
    printf("copy_guard_reset: reset %d cycles after the store, %zu writebacks of Y before it\n", delay,
           log.of(line_of(y), 0).size());
    ++round;
  }
}
