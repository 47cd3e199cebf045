// =============================================================================
// meet_a_flush.cpp : state-word flush against a store or a snoop
// =============================================================================
#include <cstdio>
#include <functional>

#include "case_tools.h"
#include "env.h"
#include "inject.h"
#include "pipe_tools.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80a40000ull;
constexpr int kFirstDelay = -2;
constexpr int kLastDelay = 40;

// The flash that marks the line and the abort note it raises are allowed to
// be this many cycles apart
constexpr uint64_t kNoteMargin = 2;

// Fabric traffic of one line during a round
struct LineTrace {
  uint64_t line = ~uint64_t(0);
  uint64_t wb_sent = 0;
  int wb_count = 0;
  int wb_id = -1;
  uint64_t wb_comp = 0;
  uint64_t reads_from = ~uint64_t(0);
  uint64_t read_sent = 0;
  uint64_t snoop_sent = 0;
  uint64_t snoop_answered = 0;
  int snoop_answer = -1;
  int snoop_beats = 0;
  uint8_t snoop_poison = 0;
  LineData snoop_data;
  int snoop_id = -1;

  void watch(const Env& env, uint64_t cycle) {
    const DutInputs& in = env.in_;
    const DutOutputs& out = env.out_;
    if (out.req_valid && !out.req.resend && out.req.line == line) {
      if (out.req.op == REQ_WB_FULL) {
        if (!wb_sent) wb_sent = cycle;
        wb_id = out.req.id;
        ++wb_count;
      }
      if (out.req.op <= REQ_UPGRADE && cycle >= reads_from && !read_sent) read_sent = cycle;
    }
    if (in.rsp_valid && in.rsp.op == RSP_COMP && in.rsp.id == wb_id && wb_sent && !wb_comp) wb_comp = cycle;
    if (in.snp_valid && in.snp.line == line) {
      snoop_sent = cycle;
      snoop_id = in.snp.id;
    }
    if (out.srsp_valid && out.srsp.id == snoop_id && snoop_sent && !snoop_answered) {
      snoop_answered = cycle;
      snoop_answer = out.srsp.op;
    }
    if (out.wdat_valid && out.wdat.snoop && out.wdat.id == snoop_id && snoop_sent) {
      for (int w = 0; w < 4; ++w) snoop_data.word[4 * out.wdat.beat + w] = out.wdat.data.word[w];
      snoop_poison |= uint8_t((out.wdat.data.poison & 15) << (4 * out.wdat.beat));
      ++snoop_beats;
    }
  }
};

// Thread 0 reads the line, opens a transaction and arms a state-word flip.
// Its next store to the line writes the upset, and the abort note that
// follows marks the line for the flush.
bool prepare_upset(Env& env, uint64_t line) {
  env.do_load(0, line);
  env.do_tx(0, OP_TXBEGIN);
  env.apb_write(reg::kErrStatus, 1);
  return arm(env, reg::kInjState, 1, 8, 8);
}

// Places `meet` at `delay` cycles from thread 0's store that writes the upset
OpP run_upset(Env& env, uint64_t line, uint64_t tag, int delay, const std::function<void()>& meet) {
  if (delay < 0) {
    meet();
    env.run(uint64_t(-delay));
  }
  OpP store = env.core.store(0, line, 0x7700000000000000ull | tag);
  if (delay >= 0) {
    env.run(uint64_t(delay));
    meet();
  }
  env.wait(store);
  if (!injected(env)) return nullptr;
  return env.do_tx(0, OP_TXABORT, false, 5);
}

// Bring-up with parity and poison provoked
bool start_upsets(Env& env) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return false;
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  env.home.config().latency_min = 20;
  env.home.config().latency_max = 40;
  return true;
}

// Line trace and thread 0's first abort note. The previous abort hook is kept
// in chained, and the test must put it back before it ends.
struct UpsetWatch {
  LineTrace trace;
  PortWatch watch;
  uint64_t note = 0;
  std::function<void(uint64_t, const AbortNote&)> chained;

  explicit UpsetWatch(Env& env) : watch(env), chained(env.core.on_abort) {
    watch.each_cycle = [this, &env](uint64_t cycle) { trace.watch(env, cycle); };
    env.core.on_abort = [this](uint64_t cycle, const AbortNote& abort_note) {
      chained(cycle, abort_note);
      if (abort_note.thread == 0 && !note) note = cycle;
    };
  }
};

}  // namespace

// =============================================================================
// State-word flush and a store
// =============================================================================
// Thread 1 stores a full word to the line from 2 cycles before thread 0's
// store that writes the upset to 40 cycles after it. A store accepted after
// the abort note must miss once the flush has invalidated the line, send its
// read only after the RSP_COMP of the poisoned WB_FULL, and keep its data.
STV_TEST(meet_a_flush_store) {
  if (!start_upsets(env)) return;
  UpsetWatch upsets(env);
  LineTrace& trace = upsets.trace;
  uint64_t& note = upsets.note;

  int round = 0, met = 0, early = 0;
  for (int delay = kFirstDelay; delay <= kLastDelay && !Log::get().stopped(); ++delay, ++round) {
    const uint64_t line = kBase + kLineBytes * uint64_t(round);
    const uint64_t value = 0x5100000000000000ull | (uint64_t(round) << 8) | uint64_t(delay + 16);
    trace = LineTrace();
    trace.line = line_of(line);

    if (!prepare_upset(env, line)) return;
    trace.reads_from = env.cycle();
    note = 0;
    OpP store;
    OpP abort = run_upset(env, line, uint64_t(round), delay, [&] { store = env.core.store(1, line + 8, value); });
    if (!abort) return;
    env.wait(store);
    env.wait_idle();
    env.run_until([&] { return trace.wb_comp != 0; }, 400, "the RSP_COMP of the poisoned WB_FULL");

    // The store's miss is held inside the L1 until that RSP_COMP, while the
    // core and the home node look idle
    const bool after_flash = note && store->accept_cycle > note + kNoteMargin;
    if (after_flash) env.run_until([&] { return trace.read_sent != 0; }, 400, "the read of the store's miss");
    env.wait_idle();
    if (Log::get().stopped()) break;

    // A store accepted before the note can be performed on the line ahead of
    // the mark, and it is then written back poisoned with the rest
    const bool before_flush = trace.wb_sent && store->accept_cycle < trace.wb_sent;
    if (after_flash && before_flush) ++met;
    if (!after_flash) ++early;

    EXPECT(env, abort->tx_rsp.status == TX_ABORTED, "delay %d: TXABORT returned %d", delay,
           abort->tx_rsp.status);
    EXPECT(env, trace.wb_count == 1, "delay %d: the marked line was written back %d times, once expected", delay,
           trace.wb_count);
    if (after_flash) {
      EXPECT(env, trace.read_sent && trace.read_sent > trace.wb_comp,
             "delay %d: the store accepted in cycle %llu sent its read in cycle %llu, the poisoned WB_FULL took "
             "RSP_COMP in cycle %llu",
             delay, (unsigned long long)store->accept_cycle, (unsigned long long)trace.read_sent,
             (unsigned long long)trace.wb_comp);
      OpP check = env.do_load(1, line + 8);
      EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == value,
             "delay %d: the stored word reads %s 0x%llx, 0x%llx expected", delay,
             status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data,
             (unsigned long long)value);
    }
    env.wait_idle();
  }

  env.core.on_abort = upsets.chained;
  printf("meet_a_flush_store: %d rounds, %d stores accepted between the abort note and the WB_FULL, %d before the "
         "note\n",
         round, met, early);
  EXPECT(env, met >= 1, "no store was accepted between the flash and the poisoned WB_FULL, so the meeting was "
                        "not reached");
}

// =============================================================================
// Snoop of a marked line
// =============================================================================
// A snoop of the line is sent from 2 cycles before thread 0's store that
// writes the upset to 40 cycles after it, SNP_INV and SNP_SHARED in turn. A
// snoop presented after the abort note finds the mark and is answered
// SRSP_ACK_DATA with every word poisoned. Either the flush had started and
// its WB_FULL was sent before the answer, or the snoop invalidated the line
// and no WB_FULL follows. A snoop that comes after the flush has left the
// line is served by the home node without the L1.
STV_TEST(meet_a_snoop_marked) {
  if (!start_upsets(env)) return;
  UpsetWatch upsets(env);
  LineTrace& trace = upsets.trace;
  uint64_t& note = upsets.note;

  int round = 0;
  int from_buffer = 0, invalidated = 0, unmarked = 0, not_held = 0;
  for (int delay = kFirstDelay; delay <= kLastDelay && !Log::get().stopped(); ++delay) {
    for (int op : {SNP_INV, SNP_SHARED}) {
      if (Log::get().stopped()) break;
      const uint64_t line = kBase + 0x4000 + kLineBytes * uint64_t(round);
      const char* name = op == SNP_INV ? "SNP_INV" : "SNP_SHARED";
      trace = LineTrace();
      trace.line = line_of(line);

      if (!prepare_upset(env, line)) return;
      note = 0;
      OpP abort = run_upset(env, line, uint64_t(round), delay,
                            [&] { env.home.send_snoop_to_l1(op, line_of(line), env.cycle()); });
      if (!abort) return;
      env.wait_idle();
      env.run(300);
      env.wait_idle();
      ++round;
      if (Log::get().stopped()) break;

      // The home node snoops the L1 only while its directory names it
      if (!trace.snoop_sent) {
        ++not_held;
        EXPECT(env, trace.wb_count == 1, "delay %d %s: the snoop was not sent and %d WB_FULL left the line", delay,
               name, trace.wb_count);
        continue;
      }
      EXPECT(env, trace.snoop_answered != 0 && (trace.snoop_answer != SRSP_ACK_DATA || trace.snoop_beats == 2),
             "delay %d %s: the snoop sent in cycle %llu was answered in cycle %llu with %d beats", delay, name,
             (unsigned long long)trace.snoop_sent, (unsigned long long)trace.snoop_answered, trace.snoop_beats);

      const bool marked = note && trace.snoop_sent > note + kNoteMargin;
      const bool poisoned = trace.snoop_answer == SRSP_ACK_DATA && trace.snoop_poison == 0xff;
      if (!poisoned) {
        ++unmarked;
        EXPECT(env, !marked,
               "delay %d %s: the snoop presented in cycle %llu, after the abort note in cycle %llu, was answered %d "
               "with poison 0x%02x, SRSP_ACK_DATA with every word poisoned expected",
               delay, name, (unsigned long long)trace.snoop_sent, (unsigned long long)note, trace.snoop_answer,
               trace.snoop_poison);
        continue;
      }
      if (trace.wb_count == 0) {
        ++invalidated;
        trace.reads_from = env.cycle();
        env.do_load(1, line + 16);
        EXPECT(env, trace.read_sent != 0,
               "delay %d %s: the line answered with poison and no flush is still held in the L1", delay, name);
      } else {
        // The writeback buffer takes the flush's line a cycle after it is
        // offered, so its REQ can leave in the cycle of the snoop answer
        ++from_buffer;
        EXPECT(env, trace.wb_count == 1 && trace.wb_sent <= trace.snoop_answered,
               "delay %d %s: %d WB_FULL, the first in cycle %llu, and the snoop answered in cycle %llu", delay,
               name, trace.wb_count, (unsigned long long)trace.wb_sent, (unsigned long long)trace.snoop_answered);
      }
      env.wait_idle();
    }
  }
  env.core.on_abort = upsets.chained;

  printf("meet_a_snoop_marked: %d rounds, %d answered poisoned with the flush under way, %d answered poisoned and "
         "invalidated with no flush, %d answered unpoisoned before the mark, %d not sent because the flush had "
         "left\n",
         round, from_buffer, invalidated, unmarked, not_held);
  EXPECT(env, invalidated >= 1, "no snoop found the mark before the flush started, so that branch was not reached");
  EXPECT(env, from_buffer >= 1, "no snoop found the flush under way, so that branch was not reached");
}
