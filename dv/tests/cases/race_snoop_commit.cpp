// =============================================================================
// race_snoop_commit.cpp : snoops swept across the commit of a write set
// =============================================================================
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80400000ull;
constexpr int kOffsets = 2 * kRaceReach + 1;

struct Variant {
  int snoop;
  bool dirty;
  const char* name;
};

const Variant kVariants[] = {
    {SNP_INV, false, "SNP_INV, clean line"},
    {SNP_INV, true, "SNP_INV, dirty line"},
    {SNP_SHARED, false, "SNP_SHARED, clean line"},
    {SNP_SHARED, true, "SNP_SHARED, dirty line"},
};

struct Round {
  int index = 0;
  int offset = 0;
  Variant variant{SNP_INV, false, ""};
  uint64_t addr = 0;
  // Reset in this many cycles after the later of the two events, 0 for none
  int reset_after = 0;
  // TXEND follows the stores at once, while their clean copy is under way
  bool copy_in_flight = false;
};

struct Seen {
  OpP end;
  uint64_t snoop_cycle = 0;
  uint64_t note_cycle = 0;
  bool reset = false;
};

uint64_t old_value(const Round& r, int w) { return 0x0100000000000000ull | (uint64_t(r.index) << 8) | uint64_t(w); }
uint64_t new_value(const Round& r, int w) { return 0x0c0d000000000000ull | (uint64_t(r.index) << 8) | uint64_t(w); }

// The line is made clean exclusive or dirty, and thread 0 writes words 0 and
// 1 of it in a transaction whose stores, and clean copy, have completed
void prepare(Env& env, const Round& r) {
  for (int w = 0; w < 2; ++w) {
    if (r.variant.dirty)
      env.do_store(1, r.addr + 8 * uint64_t(w), old_value(r, w));
    else
      env.do_load(1, r.addr + 8 * uint64_t(w));
  }
  settle(env);
  env.do_tx(0, OP_TXBEGIN);
  for (int w = 0; w < 2; ++w) env.do_store(0, r.addr + 8 * uint64_t(w), new_value(r, w));
  env.do_load(0, r.addr + 16);
  if (r.copy_in_flight) return;
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
}

// The TXEND at the base cycle and the snoop `offset` cycles later
Seen meet(Env& env, PortWatch& watch, const Round& r) {
  Seen seen;
  watch.each_cycle = [&](uint64_t c) {
    if (env.out_.abort_valid[0] && !seen.note_cycle) seen.note_cycle = c;
  };
  place(
      env, r.offset, [&] { seen.end = env.core.txop(0, OP_TXEND); },
      [&] {
        seen.snoop_cycle = env.cycle();
        env.home.send_snoop_to_l1(r.variant.snoop, line_of(r.addr), env.cycle());
      });
  if (r.reset_after) {
    env.run(uint64_t(r.reset_after));
    pulse_reset(env);
    seen.reset = true;
  } else {
    env.wait(seen.end);
  }
  env.wait_idle();
  watch.each_cycle = nullptr;
  return seen;
}

void check_round(Env& env, PortWatch& watch, const Round& r, const Seen& seen, Tally& tally) {
  const PortWatch::Snoop& snoop = watch.snoop(line_of(r.addr));
  const long measured = long(snoop.sent) - long(seen.end->accept_cycle);
  char what[160];
  snprintf(what, sizeof what, "round %d (%s, snoop %ld cycles after TXEND%s)", r.index, r.variant.name, measured,
           seen.reset ? ", then reset" : "");

  if (!seen.reset) {
    EXPECT(env, seen.end->accepted && snoop.sent == seen.snoop_cycle, "%s: TXEND accepted %d in cycle %llu, snoop "
           "sent in cycle %llu, planned %d cycles apart", what, int(seen.end->accepted),
           (unsigned long long)seen.end->accept_cycle, (unsigned long long)snoop.sent, r.offset);
    const TxRsp& rsp = seen.end->tx_rsp;
    const bool committed = rsp.status == TX_OK;
    tally.add(int(measured), committed ? "TXEND OK" : "TXEND ABORTED");
    if (committed) {
      EXPECT(env, rsp.depth == 0, "%s: TXEND OK at depth %d", what, rsp.depth);
    } else {
      EXPECT(env, rsp.depth == 0 && rsp.cause == CAUSE_CONFLICT_EXT && rsp.conflict_valid &&
                      rsp.conflict_addr == r.addr,
             "%s: TXEND ABORTED at depth %d with cause %s, conflict %d at 0x%llx", what, rsp.depth,
             cause_name(rsp.cause), int(rsp.conflict_valid), (unsigned long long)rsp.conflict_addr);
    }

    // A snoop accepted 7 or more cycles ahead of TXEND has been decided
    // before it, so the transaction must abort, and the note must follow
    // the snoop within 12 cycles
    if (measured <= -7) {
      EXPECT(env, !committed, "%s: TXEND returned OK although the snoop's conflict is decided within 6 cycles of "
             "its acceptance", what);
      EXPECT(env, seen.note_cycle && seen.note_cycle <= snoop.sent + 12, "%s: abort note in cycle %llu for a snoop "
             "accepted in cycle %llu", what, (unsigned long long)seen.note_cycle, (unsigned long long)snoop.sent);
    }

    // Snoop data is all committed or all pre-transaction
    for (int w = 0; w < 2 && snoop.answer == SRSP_ACK_DATA; ++w) {
      const uint64_t want = committed ? new_value(r, w) : env.serial.committed(r.addr + 8 * uint64_t(w));
      EXPECT(env, snoop.data.word[w] == want, "%s: TXEND %s, snoop data word %d is 0x%llx, 0x%llx expected", what,
             committed ? "OK" : "ABORTED", w, (unsigned long long)snoop.data.word[w], (unsigned long long)want);
    }
    if (committed)
      EXPECT(env, snoop.answer == SRSP_ACK_DATA, "%s: TXEND OK, but the snoop of the modified line was answered %d "
             "without data", what, snoop.answer);
  } else {
    tally.add(int(measured), "reset");
    expect_clean_threads(env, what);
  }

  memory_matches(env, r.addr, 2, what);
  for (int w = 0; w < 3; ++w) env.do_load(1, r.addr + 8 * uint64_t(w));

  // A later transaction on the line commits
  if (seen.reset) {
    env.do_tx(0, OP_TXBEGIN);
    env.do_store(0, r.addr, new_value(r, 7));
    OpP end = env.do_tx(0, OP_TXEND);
    EXPECT(env, end->done && end->tx_rsp.status == TX_OK, "%s: the next transaction on the line returned %d cause %s",
           what, end->tx_rsp.status, cause_name(end->tx_rsp.cause));
    memory_matches(env, r.addr, 2, what);
  }
}

}  // namespace

// Thread 0 holds words 0 and 1 of a line in its write set, and the line in
// its read set, when a snoop of the line is accepted from 12 cycles before
// to 12 cycles after its TXEND. The order is free (section 8). TXEND OK
// requires the snoop to have seen the committed words, TXEND ABORTED the
// pre-transaction words, and memory must hold the same afterwards.
STV_TEST(race_snoop_commit) {
  bring_up(env);
  PortWatch watch(env);
  Tally tally;
  int index = 0;
  for (const Variant& v : kVariants) {
    for (int k = 0; k < kOffsets && !Log::get().stopped(); ++k, ++index) {
      Round r;
      r.index = index;
      r.offset = k - kRaceReach;
      r.variant = v;
      r.addr = kBase + kLineBytes * uint64_t(index);
      prepare(env, r);
      Seen seen = meet(env, watch, r);
      check_round(env, watch, r, seen, tally);
    }
  }
  tally.print("race_snoop_commit");
}

// The same meeting on a dirty line, with TXEND presented right behind the
// stores, so that it waits for their clean copy and the snoop meets the
// copy as well as the commit
STV_TEST(race_snoop_commit_copy) {
  bring_up(env);
  PortWatch watch(env);
  Tally tally;
  int index = 0;
  for (int variant : {1, 3})
    for (int k = 0; k < kOffsets && !Log::get().stopped(); ++k, ++index) {
      Round r;
      r.index = index;
      r.offset = k - kRaceReach;
      r.variant = kVariants[variant];
      r.copy_in_flight = true;
      r.addr = kBase + 0x4000 + kLineBytes * uint64_t(index);
      prepare(env, r);
      Seen seen = meet(env, watch, r);
      check_round(env, watch, r, seen, tally);
    }
  tally.print("race_snoop_commit_copy");
}

// The same meeting with the block reset in the cycle after the later of the
// two events, or 1 to 12 cycles after a TXEND and snoop in one cycle. Both
// threads must come out idle with no cause, memory must match the serial
// image, and a new transaction on the line must commit.
STV_TEST(race_snoop_commit_reset) {
  bring_up(env);
  PortWatch watch(env);
  Tally tally;
  int index = 0;
  for (int pass = 0; pass < 3; ++pass) {
    const int rounds = pass < 2 ? kOffsets : kRaceReach;
    for (int k = 0; k < rounds && !Log::get().stopped(); ++k, ++index) {
      Round r;
      r.index = index;
      r.variant = kVariants[pass == 1 ? 3 : 1];
      r.offset = pass < 2 ? k - kRaceReach : 0;
      r.reset_after = pass < 2 ? 1 : k + 1;
      r.addr = kBase + 0x8000 + kLineBytes * uint64_t(index);
      prepare(env, r);
      Seen seen = meet(env, watch, r);
      check_round(env, watch, r, seen, tally);
    }
  }
  tally.print("race_snoop_commit_reset");
}

// Thread 0 writes nine lines of one set, so the least recently used one (way
// line 0) moves to the victim buffer, and a snoop of way line 0 is accepted
// from 12 cycles before to 12 cycles after the TXEND. After a commit the
// line answers from its committed entry or from where that entry drained,
// always with the committed word. After an abort memory keeps the
// pre-transaction word. A WB_FULL of way line 0 after the commit shows that
// the line was in the victim buffer.
STV_TEST(race_snoop_commit_victim) {
  bring_up(env);
  PortWatch watch(env);
  Tally tally;
  int index = 0;
  for (int snoop_op : {SNP_INV, SNP_SHARED})
    for (int offset = -kRaceReach; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index) {
      const uint64_t base = kBase + 0x10000 + kLineBytes * uint64_t(index % 64) +
                            kWayStride * uint64_t(2 * kWays) * uint64_t(1 + index / 64);
      auto way = [&](int i) { return base + kWayStride * uint64_t(i); };
      auto value = [&](int i) { return 0x0c0e000000000000ull | (uint64_t(index) << 8) | uint64_t(i); };
      settle(env);
      env.do_tx(0, OP_TXBEGIN);
      for (int i = 0; i <= kWays; ++i) env.do_store(0, way(i), value(i));
      env.do_tx(0, OP_TXSTAT);
      env.wait_idle();

      OpP end;
      uint64_t snooped = 0;
      place(
          env, offset, [&] { end = env.core.txop(0, OP_TXEND); },
          [&] {
            snooped = env.cycle();
            env.home.send_snoop_to_l1(snoop_op, line_of(way(0)), env.cycle());
          });
      const uint64_t from = env.cycle();
      env.wait(end);
      env.wait_idle();
      const PortWatch::Snoop& s = watch.snoop(line_of(way(0)));
      const int measured = int(long(snooped) - long(end->accept_cycle));
      char what[160];
      snprintf(what, sizeof what, "round %d (%s of the first of nine written lines %d cycles after TXEND)", index,
               snoop_op == SNP_INV ? "SNP_INV" : "SNP_SHARED", measured);
      const TxRsp& rsp = end->tx_rsp;
      const bool committed = rsp.status == TX_OK;
      const bool drained = watch.count(REQ_WB_FULL, line_of(way(0)), from) > 0;
      tally.add(measured, std::string(committed ? "TXEND OK" : "TXEND ABORTED") +
                              (drained ? ", way line 0 drained" : ""));
      if (!committed)
        EXPECT(env, rsp.depth == 0 && rsp.cause == CAUSE_CONFLICT_EXT && rsp.conflict_valid &&
                        rsp.conflict_addr == way(0),
               "%s: TXEND ABORTED at depth %d cause %s conflict %d at 0x%llx", what, rsp.depth,
               cause_name(rsp.cause), int(rsp.conflict_valid), (unsigned long long)rsp.conflict_addr);
      if (measured <= -7)
        EXPECT(env, !committed, "%s: TXEND returned OK although the snoop's conflict is decided within 6 cycles of "
               "its acceptance", what);
      if (s.answer == SRSP_ACK_DATA) {
        const uint64_t want = committed ? value(0) : env.serial.committed(way(0));
        EXPECT(env, s.data.word[0] == want, "%s: TXEND %s, snoop data word 0 is 0x%llx, 0x%llx expected", what,
               committed ? "OK" : "ABORTED", (unsigned long long)s.data.word[0], (unsigned long long)want);
      }
      std::vector<uint64_t> lines;
      for (int i = 0; i <= kWays; ++i) lines.push_back(way(i));
      memory_matches(env, lines, 1, what);
    }
  tally.print("race_snoop_commit_victim");
}
