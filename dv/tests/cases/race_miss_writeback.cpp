// =============================================================================
// race_miss_writeback.cpp : misses around the writebacks of their line
// =============================================================================
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase      = 0x82000000ull;
constexpr uint64_t kSetStride = uint64_t(kSets) * kLineBytes;
constexpr int      kFirst     = -4;
constexpr int      kLast      = 8;
constexpr int      kEarliest  = 5;   // REQ of a miss accepted in T, in T+5
constexpr int      kAnswered  = 2;   // an access this many cycles after RSP_COMP finds nothing held
constexpr int      kCommitHold = 40;

enum Access { LOAD_PORT0, LOAD_PORT1, STORE };
enum Origin { EVICTION, EVICTION_ANSWER, VICTIM_COMMIT, VICTIM_ANSWER };

const char* access_name(int access) {
  switch (access) {
    case LOAD_PORT0: return "load on port 0";
    case LOAD_PORT1: return "load on port 1";
    default:         return "store";
  }
}

uint64_t line_addr(int set, int index) { return kBase + kLineBytes * uint64_t(set) + kSetStride * uint64_t(index); }
uint64_t value_of(int set, int index) { return 0x3c00000000000000ull | (uint64_t(set) << 16) | uint64_t(index); }

// =============================================================================
// Fabric traffic of the round
// =============================================================================
class Wire {
 public:
  struct Event {
    uint64_t cycle;
    int op;
    int id;
    uint64_t line;
  };

  explicit Wire(Env& env) : env_(env) {
    env.per_cycle = [this](uint64_t c) { sample(c); };
  }
  ~Wire() { env_.per_cycle = nullptr; }

  uint64_t first(int op, uint64_t line, uint64_t from) const {
    for (const Event& e : reqs)
      if (e.op == op && e.line == line && e.cycle >= from) return e.cycle;
    return 0;
  }
  uint64_t first_read(uint64_t line, uint64_t from) const {
    for (const Event& e : reqs)
      if (e.op <= REQ_UPGRADE && e.line == line && e.cycle >= from) return e.cycle;
    return 0;
  }
  int id_of(int op, uint64_t line, uint64_t from) const {
    for (const Event& e : reqs)
      if (e.op == op && e.line == line && e.cycle >= from) return e.id;
    return -1;
  }
  // RSP_COMP of a writeback id, as it reaches the port
  uint64_t comp(int id, uint64_t from) const {
    for (const Event& e : comps)
      if (e.id == id && e.cycle >= from) return e.cycle;
    return 0;
  }

  std::vector<Event> reqs;
  std::vector<Event> comps;

 private:
  void sample(uint64_t c) {
    const DutOutputs& out = env_.out_;
    const DutInputs& in = env_.in_;
    if (out.req_valid && !out.req.resend) reqs.push_back({c, out.req.op, out.req.id, out.req.line});
    if (in.rsp_valid && in.rsp.op == RSP_COMP && in.rsp.id >= kFabIdWbBase && in.rsp.id < kFabIdToken)
      comps.push_back({c, RSP_COMP, in.rsp.id, 0});
  }

  Env& env_;
};

// Holds the fill of one line and the RSP_COMP of a writeback of another
class Gate {
 public:
  explicit Gate(Env& env) : env_(env) {
    env.home.on_l1_request = [this](uint64_t, const FabReq& q) {
      if (q.resend) return;
      if (fill_armed_ && q.op <= REQ_UPGRADE && q.line == fill_line_) fill_id_ = q.id;
      if (wb_armed_ && q.op == REQ_WB_FULL && q.line == wb_line_) wb_id_ = q.id;
    };
    env.home.answer_rule = [this](int id, int, bool repeat) {
      if (repeat) return int(ANSWER_SEND);
      const bool held = (fill_armed_ && id == fill_id_) || (wb_armed_ && id == wb_id_);
      return held ? int(ANSWER_HOLD) : int(ANSWER_SEND);
    };
  }
  ~Gate() {
    env_.home.on_l1_request = nullptr;
    env_.home.answer_rule = nullptr;
  }

  void arm_fill(uint64_t addr) {
    fill_line_ = line_of(addr);
    fill_id_ = -1;
    fill_armed_ = true;
  }
  void arm_writeback(uint64_t addr) {
    wb_line_ = line_of(addr);
    wb_id_ = -1;
    wb_armed_ = true;
  }
  bool fill_held() const { return fill_id_ >= 0 && env_.home.held_answers(fill_id_) > 0; }
  bool writeback_held() const { return wb_id_ >= 0 && env_.home.held_answers(wb_id_) > 0; }
  void release_fill() {
    fill_armed_ = false;
    if (fill_id_ >= 0) env_.home.release_answers(fill_id_);
  }
  void release_writeback() {
    wb_armed_ = false;
    if (wb_id_ >= 0) env_.home.release_answers(wb_id_);
  }
  void disarm() {
    release_fill();
    release_writeback();
  }

 private:
  Env& env_;
  uint64_t fill_line_ = 0;
  uint64_t wb_line_ = 0;
  int fill_id_ = -1;
  int wb_id_ = -1;
  bool fill_armed_ = false;
  bool wb_armed_ = false;
};

struct Round {
  int index = 0;
  int offset = 0;
  int thread = 0;
  int access = LOAD_PORT0;
  int origin = EVICTION;
  int set = 0;
  int victim = 0;  // index of the line that leaves the set
};

// =============================================================================
// Set-up
// =============================================================================
// Lines 0 to 7 of the set filled and written one after another, plain or by
// one transaction of thread 0, so that every round gives its set the same
// history and the same victim
void fill_set(Env& env, int set, bool tracked) {
  if (tracked) env.do_tx(0, OP_TXBEGIN);
  for (int i = 0; i < kWays; ++i) {
    env.do_store(0, line_addr(set, i), value_of(set, i));
    env.do_tx(0, OP_TXSTAT);
  }
  if (!tracked) env.wait_idle();
}

// The set's history without a racing access, to learn which line leaves
int probe_victim(Env& env, Wire& wire, int set, bool tracked) {
  fill_set(env, set, tracked);
  const uint64_t from = env.cycle();
  if (tracked) {
    env.do_store(0, line_addr(set, kWays), value_of(set, kWays));
    env.do_tx(0, OP_TXSTAT);
    OpP end = env.do_tx(0, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_OK, "probe: TXEND returned %d cause %s", end->tx_rsp.status,
           cause_name(end->tx_rsp.cause));
  } else {
    env.do_load(1, line_addr(set, kWays));
  }
  env.run_until(
      [&] {
        for (int i = 0; i < kWays; ++i)
          if (wire.first(REQ_WB_FULL, line_of(line_addr(set, i)), from)) return true;
        return false;
      },
      1000, "a WB_FULL of a line of the set");
  env.wait_idle();
  for (int i = 0; i < kWays; ++i)
    if (wire.first(REQ_WB_FULL, line_of(line_addr(set, i)), from)) return i;
  STV_FAIL(env.cycle(), "probe: no line of set %d was written back when a ninth line was filled", set);
  return -1;
}

OpP make_access(Env& env, const Round& r, uint64_t addr) {
  if (r.access == STORE) return env.core.store(r.thread, addr, 0x7e00000000000000ull | uint64_t(r.index));
  return env.core.load(r.thread, addr, SIZE_8, r.access == LOAD_PORT0 ? 0 : 1);
}

// =============================================================================
// One round
// =============================================================================
void run_round(Env& env, Wire& wire, Gate& gate, const Round& r, Tally& tally) {
  const bool victim_buffer = r.origin == VICTIM_COMMIT || r.origin == VICTIM_ANSWER;
  const bool answer = r.origin == EVICTION_ANSWER || r.origin == VICTIM_ANSWER;
  const uint64_t x = line_addr(r.set, r.victim);
  const uint64_t ninth = line_addr(r.set, kWays);
  const int fill_port = r.access == LOAD_PORT0 ? 1 : 0;
  char what[200];

  fill_set(env, r.set, victim_buffer);
  const uint64_t from = env.cycle();
  OpP access;
  OpP end;
  uint64_t base = 0;
  gate.arm_writeback(x);

  if (!victim_buffer) {
    // The ninth line's fill evicts dirty line X
    gate.arm_fill(ninth);
    OpP fill = env.core.load(1 - r.thread, ninth, SIZE_8, fill_port);
    if (!env.run_until([&] { return gate.fill_held(); }, 2000, "the held fill")) return;
    if (answer) {
      gate.release_fill();
      if (!env.run_until([&] { return gate.writeback_held(); }, 2000, "the held RSP_COMP of X")) return;
      env.wait(fill, 2000);
      env.run(20);
      place(
          env, r.offset,
          [&] {
            base = env.cycle();
            gate.release_writeback();
          },
          [&] { access = make_access(env, r, x); });
    } else {
      place(
          env, r.offset,
          [&] {
            base = env.cycle();
            gate.release_fill();
          },
          [&] { access = make_access(env, r, x); });
      env.run_until([&] { return gate.writeback_held() || (access->done && fill->done); }, 2000,
                    "the access and the fill");
      env.run(kCommitHold);
      gate.release_writeback();
    }
    env.wait(fill, 4000);
  } else {
    // Thread 0's ninth tracked store moves W line X to the victim buffer,
    // and the commit makes it a committed entry that drains
    env.do_store(0, ninth, value_of(r.set, kWays));
    env.do_tx(0, OP_TXSTAT);
    if (answer) {
      end = env.do_tx(0, OP_TXEND);
      if (!env.run_until([&] { return gate.writeback_held(); }, 2000, "the held RSP_COMP of X's drain")) return;
      env.run(20);
      place(
          env, r.offset,
          [&] {
            base = env.cycle();
            gate.release_writeback();
          },
          [&] { access = make_access(env, r, x); });
    } else {
      // The TXEND leaves once its stores are performed, one cycle after
      // it is presented here
      place(
          env, r.offset,
          [&] {
            end = env.core.txop(0, OP_TXEND);
            base = env.cycle();
          },
          [&] { access = make_access(env, r, x); });
      env.wait(end, 2000);
      env.run_until([&] { return gate.writeback_held() || access->done; }, 2000, "the access and the drain");
      env.run(kCommitHold);
      gate.release_writeback();
    }
  }
  env.wait(access, 4000);
  if (end) env.wait(end, 2000);

  // A store is done at acceptance and a drain runs after the core is idle,
  // so the round waits for the stores to be performed and then some more
  settle(env);
  env.run(100);
  env.wait_idle();
  gate.disarm();
  if (Log::get().stopped()) return;

  // Cycles at the port
  const uint64_t accepted = access->accept_cycle;
  const uint64_t written = wire.first(REQ_WB_FULL, line_of(x), from);
  const int wb_id = wire.id_of(REQ_WB_FULL, line_of(x), from);
  const uint64_t answered = wb_id >= 0 ? wire.comp(wb_id, written) : 0;
  const uint64_t read = wire.first_read(line_of(x), from);
  const bool committed = !end || end->tx_rsp.status == TX_OK;
  const int measured = int(long(accepted) - long(base));
  snprintf(what, sizeof what, "round %d (thread %d %s of X %d cycles after the %s)", r.index, r.thread,
           access_name(r.access), measured,
           answer ? "RSP_COMP of X's writeback" : victim_buffer ? "TXEND" : "ninth fill");

  EXPECT(env, !written || answered, "%s: X's WB_FULL in cycle %llu got no RSP_COMP", what,
         (unsigned long long)written);
  if (read) {
    EXPECT(env, read >= accepted + kEarliest, "%s: accepted in %llu, its REQ left in %llu, before T+%d", what,
           (unsigned long long)accepted, (unsigned long long)read, kEarliest);
    if (committed)
      EXPECT(env, written && answered && read > answered,
             "%s: X was requested in cycle %llu while its writeback was in flight (WB_FULL in %llu, RSP_COMP in %llu)",
             what, (unsigned long long)read, (unsigned long long)written, (unsigned long long)answered);
    if (answered && accepted >= answered + kAnswered && access->replays == 0)
      EXPECT(env, read == accepted + kEarliest,
             "%s: accepted in %llu, %llu cycles after RSP_COMP with nothing held, its REQ left in T+%lld, T+%d "
             "expected",
             what, (unsigned long long)accepted, (unsigned long long)(accepted - answered),
             (long long)read - (long long)accepted, kEarliest);
  }
  if (access->kind == Op::LOAD)
    EXPECT(env, access->ld_rsp.status == LD_OK, "%s: the load returned %s", what, status_name(access->ld_rsp.status));
  if (access->kind == Op::STORE_PORT && committed) {
    OpP check = env.do_load(1 - r.thread, x);
    EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == access->st.data,
           "%s: X then loads %s 0x%016llx, 0x%016llx stored", what, status_name(check->ld_rsp.status),
           (unsigned long long)check->ld_rsp.data, (unsigned long long)access->st.data);
  }

  std::string outcome = read ? "REQ in T+" + std::to_string(long(read) - long(accepted)) : "no REQ";
  if (read && answered) outcome += read > answered ? ", after RSP_COMP" : ", before RSP_COMP";
  if (!written) outcome += ", X not written back";
  if (!committed) outcome += ", aborted";
  tally.add(measured, outcome);

  // X and the ninth line at the home node
  memory_matches(env, std::vector<uint64_t>{x, ninth}, 1, what);
}

// =============================================================================
// Series
// =============================================================================
void series(Env& env, const char* test, int origin) {
  bring_up(env);
  env.home.config().beat_swap = 0.0;
  Wire wire(env);
  Gate gate(env);
  Tally tally;
  const bool victim_buffer = origin == VICTIM_COMMIT || origin == VICTIM_ANSWER;
  const int victim = probe_victim(env, wire, 0, victim_buffer);
  if (victim < 0) return;
  printf("%s: the ninth line of a set evicts line %d\n", test, victim);

  int index = 0;
  for (int thread = 0; thread < kThreads; ++thread)
    for (int access = LOAD_PORT0; access <= STORE; ++access)
      for (int offset = kFirst; offset <= kLast && !Log::get().stopped(); ++offset, ++index) {
        Round r;
        r.index = index;
        r.offset = offset;
        r.thread = thread;
        r.access = access;
        r.origin = origin;
        r.set = 1 + index;
        r.victim = victim;
        run_round(env, wire, gate, r, tally);
      }
  tally.print(test);
}

}  // namespace

// Lines 0 to 7 of a set are dirty, and a load of a ninth line evicts one of
// them (X) as a WB_FULL. A load on either port or a store of either thread
// to X is accepted from 4 cycles before to 8 cycles after the ninth line's
// fill arrives, or after the RSP_COMP of X's writeback, which is held. A
// miss of X must not send its REQ before that RSP_COMP (section 8, a miss to
// a line with a writeback in flight), never before T+5, and in T+5 exactly
// when it is accepted two or more cycles after the RSP_COMP (section 4.3).
STV_TEST(race_miss_eviction) { series(env, "race_miss_eviction", EVICTION); }
STV_TEST(race_miss_eviction_answer) { series(env, "race_miss_eviction_answer", EVICTION_ANSWER); }

// The same with X a W line of thread 0's transaction, moved to the victim
// buffer by a ninth tracked store. The access meets the TXEND, which turns X
// into a committed entry that drains as a WB_FULL, or the RSP_COMP of that
// drain. A sibling access before the commit aborts thread 0 and frees the
// entry. After the commit the access moves X back or misses, and its REQ
// waits for the drain's RSP_COMP (section 8, a miss to a line in the victim
// buffer).
STV_TEST(race_miss_victim_commit) { series(env, "race_miss_victim_commit", VICTIM_COMMIT); }
STV_TEST(race_miss_victim_answer) { series(env, "race_miss_victim_answer", VICTIM_ANSWER); }
