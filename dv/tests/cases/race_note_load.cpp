// =============================================================================
// race_note_load.cpp : tracked load responses around the abort note
// =============================================================================
#include <set>

#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase        = 0x81400000ull;
constexpr uint64_t kRoundStride = 16 * kLineBytes;
constexpr int      kTrainCycles = 28;
constexpr int      kTriggerAt   = 8;
constexpr int      kFirst       = -4;
constexpr int      kLast        = 8;
constexpr int      kCommitFirst = -8;
constexpr int      kCommitLast  = 4;
constexpr int      kMissLead    = 10;  // the held fill's release ahead of the TXABORT

enum Trigger { TRIGGER_SNOOP, TRIGGER_SIBLING, TRIGGER_TXABORT };
enum Layout { BOTH_PORTS, SIBLING_ON_1, SIBLING_ON_0 };

const char* trigger_name(int trigger) {
  switch (trigger) {
    case TRIGGER_SNOOP:   return "SNP_INV of the read line";
    case TRIGGER_SIBLING: return "sibling store to the read line";
    default:              return "TXABORT";
  }
}

const char* layout_name(int layout) {
  switch (layout) {
    case BOTH_PORTS:   return "both ports";
    case SIBLING_ON_1: return "port 0, sibling on port 1";
    default:           return "port 1, sibling on port 0";
  }
}

struct Round {
  int index = 0;
  int offset = 0;
  int trigger = TRIGGER_SNOOP;
  int thread = 0;
  int layout = BOTH_PORTS;
  bool commit = false;
  uint64_t own[2] = {0, 0};      // train lines of the thread, by port
  uint64_t sibling[2] = {0, 0};  // train lines of the sibling, by port
  uint64_t read = 0;             // the line whose conflict aborts the thread
  uint64_t miss = 0;             // a line outside the cache
};

Round make(int index, int offset, int trigger, int thread, int layout, bool commit) {
  Round r;
  r.index = index;
  r.offset = offset;
  r.trigger = trigger;
  r.thread = thread;
  r.layout = layout;
  r.commit = commit;
  const uint64_t region = kBase + kRoundStride * uint64_t(index);
  for (int p = 0; p < 2; ++p) {
    r.own[p] = region + kLineBytes * uint64_t(p);
    r.sibling[p] = region + kLineBytes * uint64_t(2 + p);
  }
  r.read = region + 4 * kLineBytes;
  r.miss = region + 5 * kLineBytes;
  return r;
}

bool own_port(const Round& r, int port) {
  return r.layout == BOTH_PORTS || (r.layout == SIBLING_ON_1 ? port == 0 : port == 1);
}

// Response cycle minus note cycle, with the statuses seen there
struct Coverage {
  std::map<int, std::set<int>> seen[kThreads][2];
  void add(int thread, int port, int relative, int status) { seen[thread][port][relative].insert(status); }
  bool covers(int thread, int port, int relative) const { return seen[thread][port].count(relative) != 0; }
};

// =============================================================================
// One round
// =============================================================================
void run_round(Env& env, PortWatch& watch, FillHold& hold, const Round& r, Tally& tally, Coverage& coverage) {
  const int t = r.thread;
  const int s = 1 - t;
  const bool mixed = r.layout != BOTH_PORTS;
  char what[240];
  snprintf(what, sizeof what, "round %d (thread %d on %s, %s, offset %d%s)", r.index, t, layout_name(r.layout),
           trigger_name(r.trigger), r.offset, r.commit ? ", before TXEND" : "");

  // Lines resident and clean
  for (int p = 0; p < 2; ++p) {
    env.core.load(0, r.own[p]);
    env.core.load(1, r.sibling[p]);
  }
  env.core.load(0, r.read);
  settle(env);

  // The thread reads the conflict line, the sibling opens its own transaction
  env.do_tx(t, OP_TXBEGIN);
  env.do_load(t, r.read);
  const uint64_t serial = env.ref.thread(t).serial;
  if (mixed) env.do_tx(s, OP_TXBEGIN);

  // A tracked miss of the thread waits for its held fill
  OpP miss;
  if (!r.commit) {
    const int miss_port = r.layout == BOTH_PORTS ? (r.index & 1) : (r.layout == SIBLING_ON_1 ? 0 : 1);
    hold.arm(r.miss);
    miss = env.core.load(t, r.miss + 8, SIZE_8, miss_port);
    if (!hold.wait_held()) return;
  }

  // Programs in cycle order
  const uint64_t base = env.cycle() + 2;
  const int64_t due = r.commit ? kTrainCycles + 3 : kTriggerAt;
  const uint64_t trigger_at = uint64_t(int64_t(base) + due + r.offset);
  std::vector<OpP> own_loads;
  std::vector<OpP> sibling_loads;
  OpP sibling_store;
  auto store_to_read_line = [&] {
    sibling_store = env.core.store(s, r.read, 0x5b5b000000000000ull | uint64_t(r.index));
    sibling_store->not_before = trigger_at;
  };
  for (int k = 0; k < kTrainCycles; ++k) {
    for (int p = 0; p < 2; ++p) {
      const uint64_t word = 8 * uint64_t(k % kLineWords);
      OpP load = own_port(r, p) ? env.core.load(t, r.own[p] + word, SIZE_8, p)
                                : env.core.load(s, r.sibling[p] + word, SIZE_8, p);
      load->not_before = base + uint64_t(k);
      (own_port(r, p) ? own_loads : sibling_loads).push_back(load);
    }
    if (r.trigger == TRIGGER_SIBLING && base + uint64_t(k) == trigger_at) store_to_read_line();
  }
  if (r.trigger == TRIGGER_SIBLING && !sibling_store) store_to_read_line();
  OpP closer;
  if (r.commit)
    closer = env.core.txop(t, OP_TXEND);
  else if (r.trigger == TRIGGER_TXABORT)
    closer = env.core.txop(t, OP_TXABORT, false, uint8_t(r.index));

  // The TXABORT follows the train, so the held fill is released around it
  const uint64_t release_at = r.trigger == TRIGGER_TXABORT
                                  ? uint64_t(int64_t(base) + kTrainCycles - kMissLead + r.offset)
                                  : trigger_at + 2;
  uint64_t note = 0;
  uint64_t released = 0;
  uint64_t snooped = 0;
  watch.each_cycle = [&](uint64_t c) {
    if (env.out_.abort_valid[t] && !note) note = c;
  };
  env.run_until(
      [&] {
        const uint64_t c = env.cycle();
        if (r.trigger == TRIGGER_SNOOP && !snooped && c == trigger_at) {
          env.home.send_snoop_to_l1(SNP_INV, line_of(r.read), c);
          snooped = c;
        }
        if (miss && !released && c == release_at) {
          hold.release();
          released = c;
        }
        bool done = c > trigger_at && (!miss || released);
        for (const OpP& load : own_loads) done &= load->done;
        for (const OpP& load : sibling_loads) done &= load->done;
        if (miss) done &= miss->done;
        if (closer) done &= closer->done;
        return done;
      },
      4000, "the train, the trigger and the closing operation");
  if (!r.commit && r.trigger != TRIGGER_TXABORT)
    env.run_until([&] { return note != 0; }, 2000, "the abort note");
  watch.each_cycle = nullptr;
  if (Log::get().stopped()) return;

  // Closing operations
  const int cause = r.trigger == TRIGGER_SNOOP     ? CAUSE_CONFLICT_EXT
                    : r.trigger == TRIGGER_SIBLING ? CAUSE_CONFLICT_SIB
                                                   : CAUSE_EXPLICIT;
  if (!closer) closer = env.do_tx(t, OP_TXABORT, false, uint8_t(r.index));
  const TxRsp& rsp = closer->tx_rsp;
  if (note) {
    const bool conflict = cause != CAUSE_EXPLICIT;
    EXPECT(env, rsp.status == TX_ABORTED && rsp.depth == 0 && rsp.cause == cause &&
                    rsp.conflict_valid == conflict && rsp.conflict_addr == (conflict ? r.read : 0) &&
                    rsp.code == (conflict ? 0 : r.index),
           "%s: %s returned status %d depth %d cause %s code %d conflict %d at 0x%llx, %s expected", what,
           op_name(closer->st.op), rsp.status, rsp.depth, cause_name(rsp.cause), rsp.code, int(rsp.conflict_valid),
           (unsigned long long)rsp.conflict_addr, cause_name(cause));
    EXPECT(env, closer->done_cycle >= note, "%s: %s answered in cycle %llu, before the abort note in %llu", what,
           op_name(closer->st.op), (unsigned long long)closer->done_cycle, (unsigned long long)note);
  } else {
    EXPECT(env, r.commit && rsp.status == TX_OK,
           "%s: %s returned status %d cause %s without an abort note", what, op_name(closer->st.op), rsp.status,
           cause_name(rsp.cause));
  }
  if (mixed) {
    OpP end = env.do_tx(s, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_OK, "%s: the sibling's transaction returned %d cause %s", what,
           end->tx_rsp.status, cause_name(end->tx_rsp.cause));
  }

  // Each tracked response against the note
  std::vector<OpP> judged = own_loads;
  if (miss) judged.push_back(miss);
  for (const OpP& load : judged) {
    if (!load->tracked || load->tx_serial != serial) {
      tally.add(0, "replayed and issued again after the transaction");
      continue;
    }
    const int port = load->issue_port;
    const bool after = note && load->done_cycle >= note;
    const int want = after ? LD_ABORTED : LD_OK;
    if (note) coverage.add(t, port, int(long(load->done_cycle) - long(note)), load->ld_rsp.status);
    EXPECT(env, load->ld_rsp.status == want,
           "%s: the load of 0x%llx on port %d accepted in %llu returned %s in cycle %llu, the note is in %llu, %s "
           "expected",
           what, (unsigned long long)load->ld.addr, port, (unsigned long long)load->accept_cycle,
           status_name(load->ld_rsp.status), (unsigned long long)load->done_cycle, (unsigned long long)note,
           status_name(want));
    if (load == miss && note)
      tally.add(int(long(load->done_cycle) - long(note)),
                std::string("miss answered at that note offset, ") + status_name(load->ld_rsp.status));
  }
  for (const OpP& load : sibling_loads)
    EXPECT(env, load->done && load->ld_rsp.status == LD_OK,
           "%s: the sibling's load of 0x%llx on port %d returned %s", what, (unsigned long long)load->ld.addr,
           load->issue_port, status_name(load->ld_rsp.status));
  if (r.commit) tally.add(r.offset, rsp.status == TX_OK ? "TXEND OK" : "TXEND ABORTED");
  if (note && r.trigger == TRIGGER_SNOOP)
    tally.add(int(long(note) - long(snooped)), "note after the snoop");
  env.wait_idle();
}

// =============================================================================
// Series
// =============================================================================
void series(Env& env, const char* test, int trigger, bool commit) {
  bring_up(env);
  env.home.config().beat_swap = 0.0;
  env.core.txabort_passes_loads = trigger == TRIGGER_TXABORT;
  PortWatch watch(env);
  FillHold hold(env);
  Tally tally;
  Coverage coverage;
  const int first = commit ? kCommitFirst : kFirst;
  const int last = commit ? kCommitLast : kLast;
  const int triggers[2] = {trigger, commit ? TRIGGER_SIBLING : trigger};
  int index = 0;
  for (int thread = 0; thread < kThreads; ++thread)
    for (int layout = BOTH_PORTS; layout <= SIBLING_ON_0; ++layout)
      for (int pass = 0; pass < (commit ? 2 : 1); ++pass)
        for (int offset = first; offset <= last && !Log::get().stopped(); ++offset, ++index)
          run_round(env, watch, hold, make(index, offset, triggers[pass], thread, layout, commit), tally, coverage);
  env.core.txabort_passes_loads = false;
  tally.print(test);
  if (Log::get().stopped()) return;

  // Every relation of response and note within the window, on every port of
  // each thread. Behind a TXABORT only the held miss answers after the note.
  for (int thread = 0; thread < kThreads; ++thread)
    for (int port = 0; port < 2; ++port) {
      std::string line;
      for (const auto& kv : coverage.seen[thread][port]) {
        if (kv.first < kFirst || kv.first > kLast) continue;
        line += " " + std::to_string(kv.first);
      }
      printf("%s: thread %d port %d, responses at note offsets%s\n", test, thread, port, line.c_str());
      if (commit) continue;
      const int cover_last = trigger == TRIGGER_TXABORT ? -1 : kLast;
      for (int relative = kFirst; relative <= cover_last; ++relative)
        EXPECT(env, coverage.covers(thread, port, relative),
               "%s: no tracked load of thread %d on port %d responded %d cycles from its abort note", test, thread,
               port, relative);
      bool late = false;
      for (const auto& kv : coverage.seen[thread][port]) late |= kv.first >= 0;
      EXPECT(env, late, "%s: no tracked load of thread %d on port %d responded in or after its abort note", test,
             thread, port);
    }
}

}  // namespace

// Thread 0 or 1 has read line Y in a transaction and sends a tracked load on
// one or both load ports in every cycle of a 28-cycle train, while the
// sibling sends its own tracked loads on the other port. A held miss of the
// thread waits for its fill. An SNP_INV of Y, a store of the sibling to Y or
// the thread's own TXABORT, which follows the train, aborts the transaction,
// placed at every offset from -4 to 8 cycles. Every tracked load that
// responds in or after the cycle of the abort note must return LD_ABORTED,
// every earlier one LD_OK with its data, and the sibling's loads LD_OK.
STV_TEST(race_note_load_snoop) { series(env, "race_note_load_snoop", TRIGGER_SNOOP, false); }
STV_TEST(race_note_load_sibling) { series(env, "race_note_load_sibling", TRIGGER_SIBLING, false); }
STV_TEST(race_note_load_txabort) { series(env, "race_note_load_txabort", TRIGGER_TXABORT, false); }

// The train ends in TXEND, and the snoop or the sibling store comes from 8
// cycles before to 4 cycles after the TXEND is due. The order of abort and
// commit is free, but a TXEND OK must have seen no note, a TXEND ABORTED
// must follow the note, and each load is judged against the note as above.
STV_TEST(race_note_load_commit) { series(env, "race_note_load_commit", TRIGGER_SNOOP, true); }
