// =============================================================================
// meet_b.cpp : conflict, token, arbiter and register meetings
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "fabric_steps.h"
#include "token_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kArea = 0x80300000ull;
constexpr uint64_t kTimeout = 0x1000;

// =============================================================================
// Observers
// =============================================================================
struct NoteLog {
  explicit NoteLog(Env& env) : env_(env), previous_(env.core.on_abort) {
    env.core.on_abort = [this](uint64_t c, const AbortNote& n) {
      if (previous_) previous_(c, n);
      notes.push_back({c, n});
    };
  }
  ~NoteLog() { env_.core.on_abort = previous_; }

  int count(int thread, uint64_t from = 0) const {
    int n = 0;
    for (const auto& e : notes) n += e.second.thread == thread && e.first >= from;
    return n;
  }

  std::vector<std::pair<uint64_t, AbortNote>> notes;

 private:
  Env& env_;
  std::function<void(uint64_t, const AbortNote&)> previous_;
};

struct SnoopAnswer {
  uint64_t cycle;
  uint64_t line;
  int op;
};

struct SnoopLog {
  explicit SnoopLog(Env& env) : env_(env), previous_(env.home.on_snoop_answered) {
    env.home.on_snoop_answered = [this](uint64_t c, const FabSnp& s, int op) {
      if (previous_) previous_(c, s, op);
      answers.push_back({c, s.line, op});
    };
  }
  ~SnoopLog() { env_.home.on_snoop_answered = previous_; }

  int retries(uint64_t from = 0) const {
    int n = 0;
    for (const auto& a : answers) n += a.op == SRSP_RETRY && a.cycle >= from;
    return n;
  }

  std::vector<SnoopAnswer> answers;

 private:
  Env& env_;
  std::function<void(uint64_t, const FabSnp&, int)> previous_;
};

// APB write driven by hand, returning the cycle of its access phase
uint64_t write_now(Env& env, uint32_t addr, uint32_t data) {
  env.in_.psel = true;
  env.in_.penable = false;
  env.in_.pwrite = true;
  env.in_.paddr = addr;
  env.in_.pwdata = data;
  env.tick();

  env.in_.penable = true;
  const uint64_t access = env.cycle();
  env.tick();
  EXPECT(env, env.out_.pready, "apb: write to 0x%03x had a wait state", addr);
  env.in_.psel = env.in_.penable = false;
  return access;
}

bool wait_snoop(Env& env, const SnoopLog& snoops, size_t count) {
  return env.run_until([&] { return snoops.answers.size() >= count; }, 2000, "the snoop answer");
}

}  // namespace

// =============================================================================
// Two conflicts of one cause
// =============================================================================
// Thread 1 writes lines A and B, and thread 0 reaches both of them 0 to 2
// cycles apart, with two loads or with a load and a store
STV_TEST(meet_b_two_sibling_conflicts) {
  bring_up(env);
  NoteLog log(env);
  int same_cycle = 0;
  char taken[13] = {0};

  for (int round = 0; round < 12 && !Log::get().stopped(); ++round) {
    const int gap = round % 3;
    const bool with_store = round >= 6;
    const uint64_t a = kArea + 0x1000 * uint64_t(round);
    const uint64_t b = a + 0x48;

    // Lines present, then written by thread 1
    env.do_store(1, a, 1);
    env.do_store(1, b, 2);
    env.wait_idle();
    const uint32_t before = read(env, reg::cnt_abort(1, CAUSE_CONFLICT_SIB));
    env.do_tx(1, OP_TXBEGIN);
    env.do_store(1, a, 0x1100 + uint64_t(round));
    env.do_store(1, b, 0x2200 + uint64_t(round));
    env.run(20);

    // Two sibling accesses
    const uint64_t start = env.cycle();
    OpP first, second;
    if (with_store) {
      first = env.core.load(0, b, SIZE_8, 0);
      if (gap) env.run(uint64_t(gap));
      second = env.core.store(0, a, 0x3300 + uint64_t(round));
    } else {
      first = env.core.load(0, a, SIZE_8, 0);
      if (gap) env.run(uint64_t(gap));
      second = env.core.load(0, b, SIZE_8, 1);
    }
    env.wait(first);
    env.wait(second);
    env.run_until([&] { return env.ref.thread(1).doomed; }, 400, "the abort of thread 1");
    OpP end = env.do_tx(1, OP_TXEND);
    env.wait_idle();

    // One abort, either address
    const TxRsp& rsp = end->tx_rsp;
    const uint64_t first_line = (with_store ? b : a) & ~uint64_t(kLineBytes - 1);
    const uint64_t second_line = (with_store ? a : b) & ~uint64_t(kLineBytes - 1);
    const uint32_t after = read(env, reg::cnt_abort(1, CAUSE_CONFLICT_SIB));
    if (first->first_accept == second->first_accept) ++same_cycle;
    taken[round] = rsp.conflict_addr == first_line ? '1' : rsp.conflict_addr == second_line ? '2' : '-';
    EXPECT(env, rsp.status == TX_ABORTED && rsp.cause == CAUSE_CONFLICT_SIB && rsp.conflict_valid,
           "round %d: TXEND status %s cause %s, ABORTED with CONFLICT_SIB expected", round, status_name(rsp.status),
           cause_name(rsp.cause));
    EXPECT(env, rsp.conflict_addr == first_line || rsp.conflict_addr == second_line,
           "round %d: conflict address 0x%llx names neither 0x%llx nor 0x%llx", round,
           (unsigned long long)rsp.conflict_addr, (unsigned long long)first_line, (unsigned long long)second_line);
    EXPECT(env, log.count(1, start) == 1, "round %d: thread 1 had %d abort notes, 1 expected", round,
           log.count(1, start));
    EXPECT(env, after - before == 1, "round %d: CNT_ABORT1_CONFLICT_SIB rose by %u, 1 expected", round,
           after - before);
  }

  printf("meet_b_two_sibling_conflicts: %d rounds with both accesses accepted in one cycle, address taken per "
         "round %s\n",
         same_cycle, taken);
  EXPECT(env, same_cycle >= 2, "only %d rounds accepted both accesses in one cycle", same_cycle);
}

// =============================================================================
// Escalated transactions
// =============================================================================
// A snoop of the holder's read line around the end of its escalated
// transaction, after an earlier snoop has opened the window. The end is a
// commit in the first half and a TXABORT in the second.
STV_TEST(meet_b_snoop_escalated_end) {
  token_bring_up(env, kTimeout);
  NoteLog notes(env);
  SnoopLog snoops(env);
  const uint64_t token_line = kArea + 0x40000;
  char retried[2][16] = {{0}, {0}};
  int64_t lead[2][15] = {{0}, {0}};
  int crossings = 0;

  for (int round = 0; round < 30 && !Log::get().stopped(); ++round) {
    const bool commit = round < 15;
    const int offset = round % 15 - 10;
    const uint64_t a = kArea + 0x20000 + 0x40 * uint64_t(round);

    // Escalated transaction with the window open
    escalate(env, 0, token_line);
    env.do_load(0, a);
    size_t seen = snoops.answers.size();
    env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
    wait_snoop(env, snoops, seen + 1);
    EXPECT(env, snoops.answers.back().op == SRSP_RETRY, "round %d: the first snoop was answered %d, RETRY expected",
           round, snoops.answers.back().op);

    // Second snoop against the end
    seen = snoops.answers.size();
    OpP end;
    if (offset < 0) {
      env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
      env.run(uint64_t(-offset));
      end = env.core.txop(0, commit ? OP_TXEND : OP_TXABORT, false, uint8_t(round));
    } else {
      end = env.core.txop(0, commit ? OP_TXEND : OP_TXABORT, false, uint8_t(round));
      env.run(uint64_t(offset));
      env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
    }
    env.wait(end);
    wait_snoop(env, snoops, seen + 1);
    const int answer = snoops.answers.back().op;
    retried[commit ? 0 : 1][round % 15] = answer == SRSP_RETRY ? 'R' : 'A';
    if (round % 15 && retried[commit ? 0 : 1][round % 15 - 1] != retried[commit ? 0 : 1][round % 15]) ++crossings;

    // The holder ends as it asked
    const TxRsp& rsp = end->tx_rsp;
    if (commit)
      EXPECT(env, rsp.status == TX_OK, "round %d (offset %d): TXEND returned %s cause %s, OK expected", round,
             offset, status_name(rsp.status), cause_name(rsp.cause));
    else
      EXPECT(env, rsp.status == TX_ABORTED && rsp.cause == CAUSE_EXPLICIT,
             "round %d (offset %d): TXABORT returned %s cause %s, ABORTED with EXPLICIT expected", round, offset,
             status_name(rsp.status), cause_name(rsp.cause));
    const uint64_t ended = end->done_cycle;
    lead[commit ? 0 : 1][round % 15] = int64_t(snoops.answers.back().cycle) - int64_t(ended);
    env.wait_idle();
    env.run(20);
    EXPECT(env, notes.count(0, ended + 1) == 0,
           "round %d (offset %d): thread 0 was aborted after its transaction ended", round, offset);
  }

  check_token_free(env, kTimeout);
  printf("meet_b_snoop_escalated_end: second snoop from offset -10 to 4, commit %s, TXABORT %s\n", retried[0],
         retried[1]);
  for (int kind = 0; kind < 2; ++kind) {
    printf("  snoop answer minus end response, %s:", kind ? "TXABORT" : "commit");
    for (int i = 0; i < 15; ++i) printf(" %lld", (long long)lead[kind][i]);
    printf("\n");
  }
  EXPECT(env, crossings >= 2, "the second snoop never changed from RETRY to a plain answer across the end");
}

// Snoops, sibling transactions and a stray dataless answer on the token id
// while the escalating TXBEGIN waits for its grant
STV_TEST(meet_b_escalate_wait_snoops) {
  token_bring_up(env, kTimeout);
  NoteLog notes(env);
  SnoopLog snoops(env);
  FabricLog fabric(env);
  const uint64_t a = kArea + 0x50000;

  // Thread 0 has read line A in every aborted attempt
  saturate_aborts(env, 0, a);
  env.home.answer_rule = [](int, int op, bool) { return int(op == REQ_TOKEN_ACQ ? ANSWER_HOLD : ANSWER_SEND); };
  OpP begin = env.core.txop(0, OP_TXBEGIN, true);
  env.run_until([&] { return fabric.count(REQ_TOKEN_ACQ) == 1; }, 400, "the TOKEN_ACQ");
  const SentReq* acquire = fabric.last(REQ_TOKEN_ACQ);
  if (!acquire) return;
  const uint64_t waiting = env.cycle();

  // Stray answers on the token id
  int strays = 0;
  const int gen = acquire->req.gen;
  env.per_cycle = [&](uint64_t c) {
    fabric.sample(c);
    if (strays < 2 && c % 37 == 0 && !env.in_.rsp_valid) {
      env.in_.rsp_valid = true;
      env.in_.rsp.op = strays == 0 ? RSP_GRANT_E : RSP_RETRY;
      env.in_.rsp.id = kFabIdToken;
      env.in_.rsp.gen = gen;
      env.dut_.settle(env.in_);
      ++strays;
    }
  };

  // Snoops and a sibling transaction on the lines of thread 0
  for (int i = 0; i < 8 && !Log::get().stopped(); ++i) {
    const uint64_t line = a + 0x40 * uint64_t(i);
    env.home.send_snoop_to_l1(i % 2 ? SNP_SHARED : SNP_INV, line_of(line), env.cycle());
    env.do_tx(1, OP_TXBEGIN);
    env.do_load(1, a);
    env.do_store(1, line, 0x7700 + uint64_t(i));
    OpP commit = env.do_tx(1, OP_TXEND);
    EXPECT(env, commit->tx_rsp.status == TX_OK, "sibling transaction %d returned %s cause %s", i,
           status_name(commit->tx_rsp.status), cause_name(commit->tx_rsp.cause));
  }
  env.run(200);
  EXPECT(env, strays == 2, "only %d stray answers were driven", strays);
  EXPECT(env, !begin->done, "the escalating TXBEGIN answered at %llu without a grant",
         (unsigned long long)begin->done_cycle);
  EXPECT(env, snoops.retries(waiting) == 0, "%d snoops were answered RETRY while the TXBEGIN waited",
         snoops.retries(waiting));
  EXPECT(env, notes.count(0, waiting) == 0 && notes.count(1, waiting) == 0,
         "an abort note was raised while the TXBEGIN waited");
  EXPECT(env, fabric.count(REQ_TOKEN_ACQ) == 1, "%d TOKEN_ACQ requests left, 1 expected",
         fabric.count(REQ_TOKEN_ACQ));

  // Grant, then the window works for the holder
  env.home.answer_rule = nullptr;
  EXPECT(env, env.home.release_answers(kFabIdToken) == 1, "no grant was held");
  env.wait(begin);
  EXPECT(env, begin->tx_rsp.status == TX_OK && begin->tx_rsp.depth == 1, "the TXBEGIN returned %s depth %d",
         status_name(begin->tx_rsp.status), begin->tx_rsp.depth);
  env.do_load(0, a);
  const size_t seen = snoops.answers.size();
  env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
  wait_snoop(env, snoops, seen + 1);
  EXPECT(env, snoops.answers.back().op == SRSP_RETRY, "a snoop of the holder's read line was answered %d",
         snoops.answers.back().op);
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "the escalated TXEND returned %s", status_name(end->tx_rsp.status));
  env.per_cycle = [&](uint64_t c) { fabric.sample(c); };
  check_token_free(env, kTimeout);
}

// Escalating TXBEGINs of both threads while the holder's TOKEN_REL waits
// for its answer. The holder asks again before or after the other thread.
STV_TEST(meet_b_both_escalate) {
  token_bring_up(env, kTimeout);
  FabricLog fabric(env);
  env.per_cycle = [&](uint64_t c) { fabric.sample(c); };
  const uint64_t lines[2] = {kArea + 0x60000, kArea + 0x61000};

  saturate_aborts(env, 0, lines[0]);
  saturate_aborts(env, 1, lines[1]);
  escalate(env, 0, lines[0]);
  int holder = 0;

  for (int step = 0; step < 6 && !Log::get().stopped(); ++step) {
    const int other = 1 - holder;
    const bool holder_first = step % 2 == 1;
    bool held = false;
    hold_first(env, REQ_TOKEN_REL, held);

    // Both threads wait behind the release
    const int releases = fabric.count(REQ_TOKEN_REL);
    OpP other_begin, holder_begin;
    if (!holder_first) other_begin = env.core.txop(other, OP_TXBEGIN, true);
    env.do_tx(holder, OP_TXABORT);
    env.run_until([&] { return fabric.count(REQ_TOKEN_REL) > releases; }, 400, "the TOKEN_REL");
    holder_begin = env.core.txop(holder, OP_TXBEGIN, true);
    if (holder_first) {
      env.run(6);
      other_begin = env.core.txop(other, OP_TXBEGIN, true);
    }
    env.run(40);
    EXPECT(env, !other_begin->done && !holder_begin->done, "step %d: a TXBEGIN answered before the release",
           step);
    EXPECT(env, other_begin->accepted && holder_begin->accepted, "step %d: a TXBEGIN was not accepted", step);
    const int acquires = fabric.count(REQ_TOKEN_ACQ);

    // The thread not granted last goes first
    env.home.answer_rule = nullptr;
    EXPECT(env, env.home.release_answers(kFabIdToken) == 1, "step %d: no release answer was held", step);
    env.run_until([&] { return other_begin->done || holder_begin->done; }, 4000, "a grant");
    EXPECT(env, other_begin->done && !holder_begin->done,
           "step %d: thread %d was granted first, thread %d expected (it was not granted last)", step,
           holder_begin->done ? holder : other, other);

    // The loser asks only once the winner's release is answered
    env.do_tx(other, OP_TXABORT);
    env.wait(holder_begin);
    EXPECT(env, fabric.count(REQ_TOKEN_ACQ) == acquires + 2, "step %d: %d TOKEN_ACQ requests, %d expected", step,
           fabric.count(REQ_TOKEN_ACQ) - acquires, 2);
    holder = holder_begin->done ? holder : other;
  }

  // Token requests and their answers alternate on the token id
  std::vector<std::pair<uint64_t, int>> events;
  for (const auto& r : fabric.reqs)
    if (r.req.id == kFabIdToken && !r.req.resend) events.push_back({r.cycle, 1});
  for (const auto& s : fabric.answers_of(kFabIdToken, 0)) events.push_back({s.cycle, 0});
  std::stable_sort(events.begin(), events.end());
  int open = 0;
  for (const auto& e : events) {
    open += e.second ? 1 : -1;
    EXPECT(env, open == 0 || open == 1, "two token requests outstanding at cycle %llu",
           (unsigned long long)e.first);
    if (open < 0 || open > 1) break;
  }
  env.do_tx(holder, OP_TXABORT);
  check_token_free(env, kTimeout);
}

// =============================================================================
// Fabric arbiters
// =============================================================================
// Misses, COMP_ACKs, dirty evictions, resends and token requests compete for
// REQ under credit stalls
STV_TEST(meet_b_req_sources) {
  token_bring_up(env, 300);
  FabricLog fabric(env);
  env.per_cycle = [&](uint64_t c) { fabric.sample(c); };
  saturate_aborts(env, 1, kArea + 0x70000);

  // Every fifth read answer lost, so its resend joins the others
  int reads = 0;
  env.home.answer_rule = [&](int, int op, bool repeat) {
    if ((op == REQ_RD_SHARED || op == REQ_RD_UNIQUE) && !repeat && reads++ % 5 == 0) return int(ANSWER_LOSE);
    return int(ANSWER_SEND);
  };
  env.home.config().credit_stall = 0.05;
  env.home.config().stall_max = 40;

  for (int burst = 0; burst < 4 && !Log::get().stopped(); ++burst) {
    const uint64_t base = kArea + 0x100000 * uint64_t(burst + 1);

    // Dirty lines of one set, then more of the same set to evict them
    for (int i = 0; i < 12; ++i) env.core.store(0, base + kSetStride * uint64_t(i), 0x5500 + uint64_t(i));

    // Loads of other sets and a token holder
    env.core.txop(1, OP_TXBEGIN, true);
    for (int i = 0; i < 16; ++i) env.core.load(1, base + 0x40 * uint64_t(i + 1), SIZE_8);
    env.core.txop(1, OP_TXABORT);
    env.wait_idle(200000);
  }
  env.home.config().credit_stall = 0.0;
  clear_rules(env);

  // Per-id order: a new request on an id follows an answer to the last one
  std::map<int, uint64_t> last_sent;
  int switches = 0, previous_op = -1;
  uint64_t previous_cycle = 0;
  for (const auto& r : fabric.reqs) {
    if (r.cycle == previous_cycle + 1 && r.req.op != previous_op) ++switches;
    previous_op = r.req.op;
    previous_cycle = r.cycle;
    if (r.req.resend || r.req.op == REQ_COMP_ACK) continue;
    auto it = last_sent.find(r.req.id);
    if (it != last_sent.end()) {
      bool answered = false;
      for (const auto& s : fabric.answers_of(r.req.id, it->second + 1)) answered |= s.cycle < r.cycle;
      EXPECT(env, answered, "id %d carried %s at %llu before the request of %llu was answered", r.req.id,
             req_name(r.req.op), (unsigned long long)r.cycle, (unsigned long long)it->second);
    }
    last_sent[r.req.id] = r.cycle;
  }

  int kinds[9] = {0}, resends = 0;
  for (const auto& r : fabric.reqs) {
    ++kinds[r.req.op];
    resends += r.req.resend;
  }
  printf("meet_b_req_sources: RD_SHARED %d, RD_UNIQUE %d, UPGRADE %d, WB_FULL %d, TOKEN_ACQ %d, TOKEN_REL %d, "
         "COMP_ACK %d, resends %d, back-to-back requests of different kinds %d\n",
         kinds[REQ_RD_SHARED], kinds[REQ_RD_UNIQUE], kinds[REQ_UPGRADE], kinds[REQ_WB_FULL], kinds[REQ_TOKEN_ACQ],
         kinds[REQ_TOKEN_REL], kinds[REQ_COMP_ACK], resends, switches);
  EXPECT(env, kinds[REQ_WB_FULL] > 0 && kinds[REQ_TOKEN_ACQ] > 0 && kinds[REQ_COMP_ACK] > 0 && resends > 0,
         "a REQ source never sent");
  check_token_free(env, 300);
}

// Clean copies and reads held at a closed REQ gate, then let through. The
// MSHRs and the writeback buffer must take turns while both still hold
// requests from before the gate opened.
STV_TEST(meet_b_req_round_robin) {
  bring_up(env);
  const uint64_t base = kArea + 0x500000;
  for (int set = 0; set < 8; ++set) env.core.store(0, base + 0x40 * uint64_t(set), 0x4400 + uint64_t(set));
  env.wait_idle();

  // Credit gate on REQ
  CreditGate gate;
  bool draining = false;
  std::vector<FabReq> drained;
  env.per_cycle = [&](uint64_t c) {
    if (draining && env.out_.req_valid) drained.push_back(env.out_.req);
    gate.step(env, c);
  };

  // Credits the L1 held are used up first
  env.do_tx(0, OP_TXBEGIN);
  gate.closed = true;
  for (int set = 8; set < 12; ++set) env.core.load(1, base + 0x40 * uint64_t(set));
  env.run(200);

  // Clean copies of the dirty lines and reads of other sets wait at the gate
  for (int set = 0; set < 8; ++set) env.core.store(0, base + 0x40 * uint64_t(set), 0x4500 + uint64_t(set));
  for (int i = 0; i < 8; ++i) env.core.load(1, base + 0x40 * uint64_t(i + 16));
  env.run(1500);

  // Open and record
  draining = true;
  gate.closed = false;
  env.do_tx(0, OP_TXEND);
  env.wait_idle();
  draining = false;
  env.per_cycle = nullptr;

  std::string order;
  for (const FabReq& q : drained)
    order += q.resend                                                                        ? 'R'
             : q.op == REQ_WB_FULL || q.op == REQ_WB_KEEP_EXCL || q.op == REQ_WB_KEEP_SHARED ? 'W'
             : q.op == REQ_TOKEN_ACQ || q.op == REQ_TOKEN_REL                                ? 'T'
                                                                                             : 'M';
  printf("meet_b_req_round_robin: REQ order after the gate opened %s\n", order.c_str());

  // Every copy and at least as many MSHR requests waited, so the two
  // sources alternate up to the last copy
  const int copies = int(std::count(order.begin(), order.end(), 'W'));
  const int mshr = int(std::count(order.begin(), order.end(), 'M'));
  EXPECT(env, copies == 8 && mshr >= 8,
         "%d clean copies and %d MSHR requests passed the gate, 8 and 8 or more expected",
         copies, mshr);
  const size_t last_copy = order.find_last_of('W');
  for (size_t i = 0; last_copy != std::string::npos && i < last_copy; ++i) {
    EXPECT(env, order[i] != order[i + 1], "REQ transfers %zu and %zu both served %s while the other source waited",
           i, i + 1, order[i] == 'W' ? "the writeback buffer" : "the MSHRs");
    if (order[i] == order[i + 1]) break;
  }
}

// Evictions of dirty lines and snoops of other dirty lines compete for WDAT
// under credit stalls
STV_TEST(meet_b_wdat_sources) {
  bring_up(env);
  struct Transfer {
    uint64_t cycle;
    bool snoop;
    int id;
    int beat;
  };
  std::vector<Transfer> transfers;
  env.per_cycle = [&](uint64_t c) {
    if (env.out_.wdat_valid) transfers.push_back({c, env.out_.wdat.snoop, env.out_.wdat.id, env.out_.wdat.beat});
  };
  env.home.config().credit_stall = 0.1;
  env.home.config().stall_max = 30;

  for (int burst = 0; burst < 6 && !Log::get().stopped(); ++burst) {
    const uint64_t base = kArea + 0x200000 + 0x100000 * uint64_t(burst);

    // Dirty lines in two sets
    for (int i = 0; i < 8; ++i) {
      env.core.store(0, base + kSetStride * uint64_t(i), 0x6600 + uint64_t(i));
      env.core.store(0, base + 0x40 + kSetStride * uint64_t(i), 0x6700 + uint64_t(i));
    }
    env.wait_idle();

    // Evict the first set while the second is snooped
    for (int i = 8; i < 16; ++i) {
      env.core.store(0, base + kSetStride * uint64_t(i), 0x6800 + uint64_t(i));
      env.home.send_snoop_to_l1(i % 2 ? SNP_SHARED : SNP_INV, line_of(base + 0x40 + kSetStride * uint64_t(i - 8)),
                                env.cycle());
      env.run(uint64_t(burst % 3));
    }
    env.wait_idle();
  }
  env.home.config().credit_stall = 0.0;
  env.wait_idle();

  // Beat 1 follows beat 0 of its line in the next transfer
  int snoop_lines = 0, writeback_lines = 0, turns = 0;
  for (size_t i = 0; i < transfers.size(); ++i) {
    const Transfer& t = transfers[i];
    if (t.beat == 0) {
      (t.snoop ? snoop_lines : writeback_lines)++;
      const bool paired = i + 1 < transfers.size() && transfers[i + 1].beat == 1 &&
                          transfers[i + 1].snoop == t.snoop && transfers[i + 1].id == t.id;
      EXPECT(env, paired, "WDAT beat 0 of %s id %d at %llu is not followed by its beat 1",
             t.snoop ? "snoop" : "writeback", t.id, (unsigned long long)t.cycle);
      if (i >= 2 && transfers[i - 1].snoop != t.snoop) ++turns;
    }
  }
  printf("meet_b_wdat_sources: %d writeback lines, %d snoop data lines, %d changes of source between lines\n",
         writeback_lines, snoop_lines, turns);
  EXPECT(env, snoop_lines > 0 && writeback_lines > 0, "WDAT carried only one source");
  env.per_cycle = nullptr;

  // Committed image after every line has left
  for (int burst = 0; burst < 6 && !Log::get().stopped(); ++burst) {
    const uint64_t base = kArea + 0x200000 + 0x100000 * uint64_t(burst);
    for (int i = 0; i < 8; ++i) env.do_load(1, base + 0x40 + kSetStride * uint64_t(i));
  }
}

// Clean copy data and snoop data held at a closed WDAT gate, then let
// through one credit every 20 cycles. The slow credits give the snoop
// engine time to have its next line ready at every line boundary.
STV_TEST(meet_b_wdat_turns) {
  constexpr uint64_t kSpacing = 50;
  bring_up(env);
  const uint64_t base = kArea + 0x600000;
  for (int set = 0; set < 16; ++set) env.core.store(0, base + 0x40 * uint64_t(set), 0x4600 + uint64_t(set));
  env.wait_idle();

  // Credit gate on WDAT
  bool closed = false, draining = false;
  int owed = 0;
  std::string order, early;
  env.per_cycle = [&](uint64_t c) {
    if (draining && env.out_.wdat_valid && env.out_.wdat.beat == 0) order += env.out_.wdat.snoop ? 'S' : 'W';
    if (closed && env.out_.wdat_valid && env.out_.wdat.beat == 0) early += env.out_.wdat.snoop ? 'S' : 'W';
    if (closed && env.in_.wdat_credit) {
      env.in_.wdat_credit = false;
      ++owed;
      env.dut_.settle(env.in_);
    } else if (!closed && owed > 0 && !env.in_.wdat_credit && c % kSpacing == 0) {
      env.in_.wdat_credit = true;
      --owed;
      env.dut_.settle(env.in_);
    }
  };

  // Copies of eight lines and snoops of eight others
  env.do_tx(0, OP_TXBEGIN);
  closed = true;
  env.run(100);
  for (int set = 0; set < 8; ++set) env.core.store(0, base + 0x40 * uint64_t(set), 0x4700 + uint64_t(set));
  for (int set = 8; set < 16; ++set)
    env.home.send_snoop_to_l1(SNP_SHARED, line_of(base + 0x40 * uint64_t(set)), env.cycle());
  env.run(1500);

  // Open and record
  draining = true;
  closed = false;
  env.run_until([&] { return owed == 0; }, 20000, "the held credits");
  env.do_tx(0, OP_TXEND);
  env.wait_idle();
  draining = false;
  env.per_cycle = nullptr;
  printf("meet_b_wdat_turns: WDAT lines on held credits %s, after the gate opened %s\n", early.c_str(),
         order.c_str());

  const std::string all = early + order;
  const int copies = int(std::count(all.begin(), all.end(), 'W'));
  const int snoops = int(std::count(all.begin(), all.end(), 'S'));
  EXPECT(env, copies == 8 && snoops == 8, "%d copy lines and %d snoop lines, 8 of each expected", copies, snoops);

  // Turns up to the last copy and the last snoop that sat in the snoop queue
  // when the gate opened. Later snoops come in only as queue credits return.
  int queued = kSnoopQueueDepth - int(std::count(early.begin(), early.end(), 'S'));
  size_t last = order.find_last_of('W');
  for (size_t i = 0; i < order.size(); ++i)
    if (order[i] == 'S' && --queued == 0) last = std::min(last, i);
  if (queued > 0) last = std::string::npos;
  for (size_t i = 0; last != std::string::npos && i < last; ++i) {
    EXPECT(env, order[i] != order[i + 1], "WDAT lines %zu and %zu both came from %s while the other source waited",
           i, i + 1, order[i] == 'W' ? "the writeback buffer" : "the snoop engine");
    if (order[i] == order[i + 1]) break;
  }
  EXPECT(env, last != std::string::npos && last >= 3, "fewer than two turns could be checked");
}

// =============================================================================
// Registers
// =============================================================================
// CTRL.CNT_CLEAR written in each cycle around a commit point or an abort note
STV_TEST(meet_b_cnt_clear) {
  bring_up(env);
  NoteLog notes(env);
  std::map<int, int> reached;

  for (int round = 0; round < 28 && !Log::get().stopped(); ++round) {
    const bool commit = round < 14;
    const int delay = round % 14;
    const uint64_t a = kArea + 0x300000 + 0x40 * uint64_t(round);
    env.do_store(0, a, 1);
    env.wait_idle();
    env.do_tx(0, OP_TXBEGIN);
    env.do_store(0, a, 0x9900 + uint64_t(round));
    env.do_tx(0, OP_TXSTAT);
    env.run(10);

    // Event and clear
    const size_t seen = notes.notes.size();
    OpP end = env.core.txop(0, commit ? OP_TXEND : OP_TXABORT, false, 3);
    env.run(uint64_t(delay));
    const uint64_t clear = write_now(env, reg::kCtrl, reg::kCtrlReset | 2u);
    env.wait(end);
    env.run(8);
    uint64_t event = end->done_cycle;
    if (!commit) {
      EXPECT(env, notes.notes.size() == seen + 1, "round %d: %zu abort notes, 1 expected", round,
             notes.notes.size() - seen);
      if (notes.notes.size() != seen + 1) continue;
      // An abort is counted in the cycle of its note
      event = notes.notes.back().first;
    }

    // Counted only after the clear cycle
    const uint32_t count = read(env, commit ? reg::kCntCommit0 : reg::cnt_abort(0, CAUSE_EXPLICIT));
    const uint32_t want = event > clear ? 1 : 0;
    const int distance = int(int64_t(event) - int64_t(clear));
    reached[distance]++;
    EXPECT(env, count == want, "round %d: %s %d cycles from the clear, counter %u, %u expected", round,
           commit ? "commit point" : "abort note", distance, count, want);
  }

  printf("meet_b_cnt_clear: event minus clear cycle reached:");
  for (const auto& r : reached) printf(" %d(%d)", r.first, r.second);
  printf("\n");
  EXPECT(env, reached.count(-1) && reached.count(0) && reached.count(1),
         "the sweep missed the cycle before, of or after the clear");
}

// A W1C write of IRQ_STATUS.TIMEOUT, then of ERR_STATUS.VALID, in each cycle
// around a FAB_TIMEOUT event. irq_o on another source marks the event cycle,
// and its delay behind the status bit is measured on a plain clear first.
STV_TEST(meet_b_status_clear) {
  constexpr uint64_t kShort = 100;
  bring_up(env);
  set_timeout(env, kShort);
  FabricLog fabric(env);
  // First answers lost, the repeats for the resends delivered
  env.home.answer_rule = [](int, int op, bool repeat) {
    return int((op == REQ_RD_SHARED || op == REQ_RD_UNIQUE) && !repeat ? ANSWER_LOSE : ANSWER_SEND);
  };

  // irq_o watched from every cycle
  bool watching = false;
  uint64_t rise = 0;
  env.per_cycle = [&](uint64_t c) {
    fabric.sample(c);
    if (watching && !rise && env.out_.irq) rise = c;
  };

  // One timed-out read, returning the cycle its REQ left
  int next_line = 0;
  auto timed_read = [&](OpP* load) {
    const uint64_t a = kArea + 0x400000 + 0x40 * uint64_t(next_line++);
    const int sent = fabric.count(REQ_RD_SHARED) + fabric.count(REQ_RD_UNIQUE);
    *load = env.core.load(0, a);
    env.run_until([&] { return fabric.count(REQ_RD_SHARED) + fabric.count(REQ_RD_UNIQUE) > sent; }, 200,
                  "the read");
    return std::make_pair(fabric.reqs.back().cycle, a);
  };

  // Delay of irq_o behind a status bit change
  OpP load;
  timed_read(&load);
  env.wait(load);
  env.run(20);
  env.apb_write(reg::kIrqEnable, reg::kIrqTimeout);
  env.run(4);
  EXPECT(env, env.out_.irq, "irq_o is low with IRQ_STATUS.TIMEOUT set and enabled");
  const uint64_t cleared = write_now(env, reg::kIrqStatus, reg::kIrqTimeout);
  uint64_t fall = 0;
  for (int i = 0; i < 8 && !fall; ++i) {
    env.tick();
    if (!env.out_.irq) fall = env.cycle() - 1;
  }
  EXPECT(env, fall > cleared, "irq_o did not fall after the clear");
  const int lag = int(fall - cleared);

  std::map<int, int> reached[2];
  for (int pass = 0; pass < 2 && !Log::get().stopped(); ++pass) {
    const bool irq_bit = pass == 0;
    for (int shift = -4; shift <= 8 && !Log::get().stopped(); ++shift) {
      // Old event in the log and in IRQ_STATUS, the witness bit clear
      timed_read(&load);
      env.wait(load);
      env.run(20);
      if (irq_bit) {
        env.apb_write(reg::kIrqEnable, reg::kIrqLogOverflow);
        env.apb_write(reg::kIrqStatus, reg::kIrqLogOverflow);
      } else {
        env.apb_write(reg::kIrqEnable, reg::kIrqTimeout);
        env.apb_write(reg::kIrqStatus, reg::kIrqTimeout);
      }
      const uint32_t old_status = read(env, reg::kErrStatus);
      const uint32_t old_irq = read(env, reg::kIrqStatus);
      EXPECT(env, (old_status & 1) && (!irq_bit || (old_irq & reg::kIrqTimeout)),
             "no earlier timeout is held before the sweep (ERR_STATUS 0x%08x, IRQ_STATUS 0x%08x)", old_status,
             old_irq);

      // New timeout and the clear
      const auto sent = timed_read(&load);
      rise = 0;
      watching = true;
      const uint64_t target = uint64_t(int64_t(sent.first + kShort) + shift);
      env.run_until([&] { return env.cycle() + 1 >= target; }, 400, "the clear cycle");
      const uint64_t write = irq_bit ? write_now(env, reg::kIrqStatus, reg::kIrqTimeout)
                                     : write_now(env, reg::kErrStatus, 1);
      env.run(40);
      watching = false;
      env.wait(load);
      env.run(8);
      EXPECT(env, rise != 0, "no event marked on irq_o");
      if (!rise) continue;
      const uint64_t event = rise - uint64_t(lag);
      const int distance = int(int64_t(event) - int64_t(write));
      reached[pass][distance]++;

      // The event wins when it is not earlier than the clear
      const bool kept = event >= write;
      if (irq_bit) {
        const bool set = (read(env, reg::kIrqStatus) & reg::kIrqTimeout) != 0;
        EXPECT(env, set == kept, "TIMEOUT %d cycles from its W1C: bit %d, %d expected", distance, set, kept);
      } else {
        const uint32_t status = read(env, reg::kErrStatus);
        const uint32_t overflow = read(env, reg::kErrOverflow);
        const uint64_t logged = err_addr(env);
        if (kept)
          EXPECT(env,
                 (status & 1) && ((status >> 4) & 15) == uint32_t(reg::kFabTimeoutClass) && overflow == 0 &&
                     logged == sent.second,
                 "TIMEOUT %d cycles from the VALID W1C: ERR_STATUS 0x%08x, overflow %u, address 0x%llx, the new "
                 "event at 0x%llx with no overflow expected",
                 distance, status, overflow, (unsigned long long)logged, (unsigned long long)sent.second);
        else
          EXPECT(env, !(status & 1) && overflow == 0,
                 "TIMEOUT %d cycles before the VALID W1C: ERR_STATUS 0x%08x, overflow %u, an empty log expected",
                 -distance, status, overflow);
      }
    }
  }
  clear_rules(env);
  env.per_cycle = nullptr;

  printf("meet_b_status_clear: irq_o lag %d, event minus W1C cycle reached (IRQ):", lag);
  for (const auto& r : reached[0]) printf(" %d(%d)", r.first, r.second);
  printf(", (VALID):");
  for (const auto& r : reached[1]) printf(" %d(%d)", r.first, r.second);
  printf("\n");
  for (int pass = 0; pass < 2; ++pass)
    EXPECT(env, reached[pass].count(-1) && reached[pass].count(0) && reached[pass].count(1),
           "the %s sweep missed the cycle before, of or after the W1C", pass ? "VALID" : "IRQ");
}
