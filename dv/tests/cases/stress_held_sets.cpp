// =============================================================================
// stress_held_sets.cpp : random fills into held sets, with marked copies
// =============================================================================
#include <algorithm>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "case_tools.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kWayStride    = uint64_t(kSets) * kLineBytes;
constexpr int      kFirstSet     = 40;
constexpr int      kHeldSets     = 3;
constexpr int      kLinesPerSet  = 12;
constexpr uint64_t kRunCycles    = 150000;
constexpr uint64_t kDrainCycles  = 200000;
constexpr uint64_t kWatchdogPad  = 400000;
constexpr uint64_t kHoldMin      = 200;
constexpr uint64_t kHoldMax      = 1500;
constexpr uint64_t kHammerMin    = 100;
constexpr uint64_t kHammerMax    = 800;
constexpr int      kHoldWindow   = 3;   // cycles after a rollback with no WB_KEEP_EXCL REQ offered

bool is_read(int op) { return op == REQ_RD_SHARED || op == REQ_RD_UNIQUE || op == REQ_UPGRADE; }
bool is_wb(int op) { return op >= REQ_WB_FULL && op <= REQ_WB_KEEP_SHARED; }

// =============================================================================
// Fabric port monitor
// =============================================================================
// Fills from grant to COMP_ACK, writebacks from REQ to RSP_COMP, snoop data,
// and WB_KEEP_EXCL requests against the abort notes of both threads
class Monitor {
 public:
  struct Writeback {
    int op = -1;
    uint64_t line = 0;
    uint64_t sent = 0;
    uint64_t answered = 0;
    int beats = 0;
    uint8_t poison = 0;
  };
  struct Fill {
    uint64_t line = 0;
    uint64_t granted = 0;
  };

  explicit Monitor(Env& env) : env_(env) {}

  void sample(uint64_t c) {
    const DutInputs& in = env_.in_;
    const DutOutputs& out = env_.out_;

    if (out.abort_valid[0] || out.abort_valid[1]) notes_.push_back(c);
    if (out.irq && !irq_high_) inject_writes.push_back(c - 3);
    irq_high_ = out.irq;
    while (!notes_.empty() && notes_.front() + kHoldWindow + 2 < c) notes_.pop_front();

    if (out.req_valid && !out.req.resend) {
      const FabReq& q = out.req;
      if (is_read(q.op)) {
        read_line_[q.id] = q.line;
        beats_[q.id] = 0;
        in_flight.insert(q.line);
      }
      if (q.op == REQ_WB_FULL) held.emplace(q.line, std::make_pair(c, kGone));
      if (q.op == REQ_WB_KEEP_SHARED) held.emplace(q.line, std::make_pair(c, kShared));
      if (is_wb(q.op)) {
        Writeback w;
        w.op = q.op;
        w.line = q.line;
        w.sent = c;
        wb_open_[q.id] = writebacks.size();
        writebacks.push_back(w);
        in_flight.insert(q.line);
        if (q.op == REQ_WB_KEEP_EXCL) check_hold(q.line, c);
      }
      if (q.op == REQ_COMP_ACK) {
        auto it = granted_.find(q.id);
        if (it != granted_.end() && it->second.line == q.line) {
          const uint64_t took = c - it->second.granted;
          longest_install = std::max(longest_install, took);
          total_install += took;
          ++installs;
          if (took > 1000) ++slow_installs;
          granted_.erase(it);
          in_flight.erase(q.line);
        }
      }
    }

    if (out.wdat_valid && !out.wdat.snoop && wb_open_.count(out.wdat.id)) {
      Writeback& w = writebacks[wb_open_[out.wdat.id]];
      w.poison |= uint8_t((out.wdat.data.poison & 0xf) << (4 * out.wdat.beat));
      ++w.beats;
    }
    if (in.rsp_valid && in.rsp.op == RSP_COMP && wb_open_.count(in.rsp.id)) {
      Writeback& w = writebacks[wb_open_[in.rsp.id]];
      w.answered = c;
      in_flight.erase(w.line);
      wb_open_.erase(in.rsp.id);
    }

    // Grants
    if (in.rdat_valid && read_line_.count(in.rdat.id) && ++beats_[in.rdat.id] == 2) {
      held.emplace(read_line_[in.rdat.id], std::make_pair(c, in.rdat.exclusive ? kExclusive : kShared));
      grant(in.rdat.id, c);
    }
    if (in.rsp_valid && in.rsp.op == RSP_GRANT_E && read_line_.count(in.rsp.id)) {
      held.emplace(read_line_[in.rsp.id], std::make_pair(c, kExclusive));
      grant(in.rsp.id, c);
    }
    if (in.rsp_valid && in.rsp.op == RSP_RETRY && read_line_.count(in.rsp.id)) read_line_.erase(in.rsp.id);

    // Snoops and their data
    if (in.snp_valid) {
      snoop_line_[in.snp.id] = in.snp.line;
      snoop_inv_[in.snp.id] = in.snp.op == SNP_INV;
    }
    if (out.srsp_valid) {
      ++srsp[out.srsp.op & 3];
      if (snoop_inv_[out.srsp.id] && out.srsp.op != SRSP_RETRY) invalidated.emplace(snoop_line_[out.srsp.id], c);
      if (out.srsp.op != SRSP_RETRY)
        held.emplace(snoop_line_[out.srsp.id], std::make_pair(c, snoop_inv_[out.srsp.id] ? kGone : kShared));
      if (out.srsp.op == SRSP_ACK_DATA) snoop_poison_[out.srsp.id] = 0;
    }
    if (out.wdat_valid && out.wdat.snoop && snoop_poison_.count(out.wdat.id)) {
      uint8_t& p = snoop_poison_[out.wdat.id];
      p |= uint8_t((out.wdat.data.poison & 0xf) << (4 * out.wdat.beat));
      if (out.wdat.beat == 1) {
        if (p == 0xff) poisoned_snoops.push_back({snoop_line_[out.wdat.id], c});
        snoop_poison_.erase(out.wdat.id);
      }
    }
  }

  // What the fabric last left the L1 holding of a line by a cycle
  int holding(uint64_t line, uint64_t by) const {
    int state = kGone;
    uint64_t latest = 0;
    auto range = held.equal_range(line);
    for (auto it = range.first; it != range.second; ++it)
      if (it->second.first <= by && it->second.first >= latest) {
        latest = it->second.first;
        state = it->second.second;
      }
    return state;
  }

  // Fills granted and not yet acknowledged, as a text for the report
  std::string waiting() const {
    std::string s;
    for (const auto& kv : granted_)
      s += " id " + std::to_string(kv.first) + " line 0x" + hex(kv.second.line << kOffsetBits) + " granted in cycle " +
           std::to_string(kv.second.granted);
    return s;
  }
  size_t not_installed() const { return granted_.size(); }

  std::vector<Writeback> writebacks;
  std::vector<std::pair<uint64_t, uint64_t>> poisoned_snoops;  // (line, cycle)
  std::set<uint64_t> in_flight;
  uint64_t installs = 0;
  uint64_t slow_installs = 0;
  uint64_t longest_install = 0;
  uint64_t total_install = 0;
  uint64_t srsp[4] = {0, 0, 0, 0};
  static constexpr int kGone = 0;
  static constexpr int kShared = 1;
  static constexpr int kExclusive = 2;
  std::multimap<uint64_t, std::pair<uint64_t, int>> held;  // line -> (cycle, kGone, kShared or kExclusive)
  std::multimap<uint64_t, uint64_t> grants_by_line;  // line -> cycle
  std::multimap<uint64_t, uint64_t> invalidated;     // line -> SRSP cycle of an SNP_INV
  std::vector<uint64_t> inject_writes;  // cycle of each flipped write, three before irq_o rises for INJ_DONE
  int held_copy_faults = 0;
  std::string first_held_copy;
  uint64_t copies_near_rollback = 0;

 private:
  static std::string hex(uint64_t v) {
    char buf[24];
    snprintf(buf, sizeof buf, "%llx", (unsigned long long)v);
    return buf;
  }
  void grant(int id, uint64_t c) {
    granted_[id] = {read_line_[id], c};
    grants_by_line.emplace(read_line_[id], c);
    read_line_.erase(id);
  }

  // The rollback is in the cycle before its note. Where the offer is taken
  // from the specification leaves open, so only the cycles in which every
  // reading forbids the REQ at the port fail, and the edges are counted.
  void check_hold(uint64_t line, uint64_t c) {
    for (uint64_t note : notes_) {
      if (c + 1 < note || c > note + kHoldWindow + 1) continue;
      ++copies_near_rollback;
      if (c < note + 1 || c > note + kHoldWindow - 1) continue;
      if (++held_copy_faults > 1) continue;
      char text[160];
      snprintf(text, sizeof text, "line 0x%llx in cycle %llu, %llu cycles after the note in cycle %llu",
               (unsigned long long)(line << kOffsetBits), (unsigned long long)c, (unsigned long long)(c - note),
               (unsigned long long)note);
      first_held_copy = text;
    }
  }

  Env& env_;
  std::deque<uint64_t> notes_;
  bool irq_high_ = false;
  std::map<int, uint64_t> read_line_;
  std::map<int, int> beats_;
  std::map<int, Fill> granted_;
  std::map<int, size_t> wb_open_;
  std::map<int, uint64_t> snoop_line_;
  std::map<int, bool> snoop_inv_;
  std::map<int, uint8_t> snoop_poison_;
};

// =============================================================================
// Random programs over a few sets
// =============================================================================
// Twelve lines in each of three sets, so every fill into them needs a victim.
// Plain stores of thread t go to the words whose index has t's parity, so a
// word has one plain writer while its stores are pending.
struct Program {
  Env& env;
  Rng rng;
  uint64_t base;
  bool stopping = false;
  bool paused[2] = {false, false};    // no new units
  bool scripted[2] = {false, false};  // the test drives the thread
  int closing[2] = {0, 0};
  uint64_t counter = 0;
  uint64_t units = 0;
  uint64_t txs = 0;

  Program(Env& e, uint64_t seed, uint64_t region) : env(e), rng(seed), base(region) {}

  uint64_t line(int set, int index) const {
    return base + uint64_t(kFirstSet + set) * kLineBytes + kWayStride * uint64_t(index);
  }
  uint64_t any_line() { return line(int(rng.below(kHeldSets)), int(rng.below(kLinesPerSet))); }
  uint64_t value(int t) { return (uint64_t(0xC4 + t) << 56) | (++counter << 8) | rng.below(256); }

  void load(int t) {
    const int size = int(rng.below(4));
    const uint64_t offset = 8 * rng.below(8) + uint64_t(size_bytes(size)) * rng.below(uint64_t(8 / size_bytes(size)));
    env.core.load(t, any_line() + offset, size);
  }
  void plain_store(int t) {
    const uint64_t word = 2 * rng.below(4) + uint64_t(t);
    const uint8_t mask = rng.chance(0.3) ? uint8_t(1u << rng.below(8)) : 0xff;
    env.core.store(t, any_line() + 8 * word, value(t), mask);
  }
  void tracked_store(int t) {
    const uint8_t mask = rng.chance(0.3) ? uint8_t(rng.next() | 1) : 0xff;
    env.core.store(t, any_line() + 8 * rng.below(8), value(t), mask);
  }

  void generate(int t) {
    ++units;
    if (rng.chance(0.35)) {
      const int n = rng.range(1, 6);
      for (int i = 0; i < n; ++i) rng.chance(0.45) ? plain_store(t) : load(t);
      return;
    }
    ++txs;
    env.core.txop(t, OP_TXBEGIN, rng.chance(0.1));
    int depth = 1;
    const int n = rng.range(2, 10);
    for (int i = 0; i < n; ++i) {
      if (rng.chance(0.04)) {
        env.core.txop(t, OP_TXBEGIN);
        ++depth;
      }
      if (rng.chance(0.04)) {
        env.core.txop(t, OP_TXSUSPEND);
        if (rng.chance(0.5)) plain_store(t);
        load(t);
        env.core.txop(t, OP_TXRESUME);
      }
      rng.chance(0.45) ? tracked_store(t) : load(t);
      if (rng.chance(0.04)) env.core.txop(t, OP_TXSTAT);
      if (depth > 1 && rng.chance(0.3)) {
        env.core.txop(t, OP_TXEND);
        --depth;
      }
    }
    if (rng.chance(0.2)) {
      env.core.txop(t, OP_TXABORT, false, uint8_t(rng.next()));
      return;
    }
    for (; depth > 0; --depth) env.core.txop(t, OP_TXEND);
  }

  // After an abort note the rest of the transaction is dropped, and the
  // transaction is closed with TXABORT or with TXENDs
  void step() {
    for (int t = 0; t < 2; ++t) {
      if (scripted[t]) continue;
      const RefThread& th = env.ref.thread(t);
      switch (closing[t]) {
        case 0:
          if (th.doomed) {
            closing[t] = 1;
            env.core.flush_program(t);
          }
          break;
        case 1:
          if (env.core.queued(t) || env.core.tx_in_flight(t) || env.core.loads_in_flight(t)) break;
          if (th.depth > 0 && th.doomed) {
            if (th.suspended) env.core.txop(t, OP_TXRESUME);
            if (rng.chance(0.5)) {
              env.core.txop(t, OP_TXABORT, false, 0x11);
            } else {
              for (int d = 0; d < th.depth; ++d) env.core.txop(t, OP_TXEND);
            }
            closing[t] = 2;
          } else {
            closing[t] = 0;
          }
          break;
        default:
          if (!th.doomed || th.depth == 0) closing[t] = 0;
          break;
      }
      if (closing[t] || paused[t]) continue;
      while (!stopping && env.core.queued(t) < 8) generate(t);
    }
  }

  bool drained() const {
    return env.core.idle() && !closing[0] && !closing[1] && env.ref.thread(0).depth == 0 &&
           env.ref.thread(1).depth == 0;
  }
};

// =============================================================================
// Fabric and bank pressure
// =============================================================================
// Writeback answers are held for a while and released. Snoops go to lines of
// the sets, half of them to lines with a fill or a writeback in flight. Both
// load ports now and then read one bank of the sets, so store data buffer
// entries wait for their bank.
struct Pressure {
  Env& env;
  Program& program;
  Monitor& monitor;
  Rng rng;
  bool holding = false;
  uint64_t hold_until = 0;
  uint64_t hammer_until = 0;
  uint64_t hammer_word = 0;
  double snoop_p = 1.0 / 120;
  uint64_t holds = 0;
  uint64_t hammers = 0;
  uint64_t snoops[2] = {0, 0};
  uint64_t snoops_in_flight = 0;

  Pressure(Env& e, Program& p, Monitor& m, uint64_t seed) : env(e), program(p), monitor(m), rng(seed) {
    env.core.stream = [this](int t, bool store) -> OpP {
      if (store || env.cycle() >= hammer_until || program.stopping) return nullptr;
      return env.core.load(t, hammer_word + (rng.chance(0.5) ? 0 : 8));
    };
  }
  ~Pressure() { env.core.stream = nullptr; }

  void release() {
    holding = false;
    env.home.answer_rule = nullptr;
    for (int id = kFabIdWbBase; id < kFabIdWbBase + kWbEntries; ++id) env.home.release_answers(id);
  }

  void step(uint64_t c) {
    if (holding && c >= hold_until) release();
    if (!holding && !program.stopping && rng.chance(1.0 / 2500)) {
      holding = true;
      ++holds;
      hold_until = c + kHoldMin + rng.below(kHoldMax - kHoldMin);
      env.home.answer_rule = [](int, int op, bool) { return is_wb(op) ? int(ANSWER_HOLD) : int(ANSWER_SEND); };
    }
    if (c >= hammer_until && !program.stopping && rng.chance(1.0 / 1500)) {
      ++hammers;
      hammer_until = c + kHammerMin + rng.below(kHammerMax - kHammerMin);
      hammer_word = program.any_line() + 8 * rng.below(7);
    }
    if (!program.stopping && rng.chance(snoop_p)) {
      uint64_t target = line_of(program.any_line());
      if (!monitor.in_flight.empty() && rng.chance(0.5)) {
        auto it = monitor.in_flight.begin();
        std::advance(it, long(rng.below(monitor.in_flight.size())));
        target = *it;
        ++snoops_in_flight;
      }
      const int op = rng.chance(0.5) ? SNP_INV : SNP_SHARED;
      ++snoops[op];
      env.home.send_snoop_to_l1(op, target, c);
    }
  }
};

// =============================================================================
// Checks at the end
// =============================================================================
// Both threads close, every line is snooped out, and memory must hold the
// serial image in every word that is not poisoned. Returns the lines with a
// poisoned word.
std::set<uint64_t> check_memory(Env& env, Program& program, const char* name) {
  std::set<uint64_t> poisoned;
  if (Log::get().stopped()) return poisoned;
  for (int t : {0, 1}) env.do_tx(t, OP_TXSTAT);
  env.wait_idle(kDrainCycles);
  for (int set = 0; set < kHeldSets; ++set)
    for (int index = 0; index < kLinesPerSet; ++index)
      env.home.send_snoop_to_l1(SNP_INV, line_of(program.line(set, index)), env.cycle());
  env.wait_idle(kDrainCycles);
  int words = 0;
  for (int set = 0; set < kHeldSets; ++set) {
    for (int index = 0; index < kLinesPerSet; ++index) {
      const uint64_t line = program.line(set, index);
      const LineData& held = env.home.memory(line_of(line));
      if (held.poison) poisoned.insert(line_of(line));
      for (int word = 0; word < kLineWords; ++word) {
        if ((held.poison >> word) & 1) continue;
        ++words;
        const uint64_t want = env.serial.committed(line + 8 * uint64_t(word));
        EXPECT(env, held.word[word] == want, "%s: memory word %d of line 0x%llx holds 0x%llx, 0x%llx expected", name,
               word, (unsigned long long)line, (unsigned long long)held.word[word], (unsigned long long)want);
      }
    }
  }
  printf("%s: %d memory words compared with the serial image, %zu lines with poisoned words\n", name, words,
         poisoned.size());
  EXPECT(env, words > 0, "%s: no memory word was compared", name);
  return poisoned;
}

void print_figures(Env& env, const Program& program, const Pressure& pressure, const Monitor& monitor,
                   const char* name) {
  const RefStats& rs = env.ref.stats();
  const HomeStats& hs = env.home.stats();
  uint64_t copies = 0;
  uint64_t full = 0;
  for (const auto& w : monitor.writebacks) {
    copies += w.op == REQ_WB_KEEP_EXCL;
    full += w.op == REQ_WB_FULL;
  }
  printf("%s: %llu units (%llu transactions), commits %llu/%llu, aborts %llu/%llu, loads checked %llu\n", name,
         (unsigned long long)program.units, (unsigned long long)program.txs, (unsigned long long)rs.commits[0],
         (unsigned long long)rs.commits[1], (unsigned long long)rs.aborts[0], (unsigned long long)rs.aborts[1],
         (unsigned long long)rs.loads_checked);
  printf("%s: aborts by cause", name);
  for (int c = 1; c < 10; ++c) printf(" %s %llu", cause_name(c), (unsigned long long)rs.causes[c]);
  printf("\n");
  printf("%s: %llu fills installed, longest grant to COMP_ACK %llu cycles, mean %.1f, %llu over 1,000; %llu "
         "WB_KEEP_EXCL, %llu WB_FULL, %llu RD_SHARED, %llu RD_UNIQUE, %llu UPGRADE\n",
         name, (unsigned long long)monitor.installs, (unsigned long long)monitor.longest_install,
         monitor.installs ? double(monitor.total_install) / double(monitor.installs) : 0.0,
         (unsigned long long)monitor.slow_installs, (unsigned long long)copies, (unsigned long long)full,
         (unsigned long long)hs.l1_reqs[REQ_RD_SHARED], (unsigned long long)hs.l1_reqs[REQ_RD_UNIQUE],
         (unsigned long long)hs.l1_reqs[REQ_UPGRADE]);
  printf("%s: %llu writeback holds, %llu bank hammers, %llu SNP_INV and %llu SNP_SHARED (%llu to lines in flight), "
         "SRSP ACK %llu ACK_DATA %llu RETRY %llu\n",
         name, (unsigned long long)pressure.holds, (unsigned long long)pressure.hammers,
         (unsigned long long)pressure.snoops[SNP_INV], (unsigned long long)pressure.snoops[SNP_SHARED],
         (unsigned long long)pressure.snoops_in_flight, (unsigned long long)monitor.srsp[SRSP_ACK],
         (unsigned long long)monitor.srsp[SRSP_ACK_DATA], (unsigned long long)monitor.srsp[SRSP_RETRY]);
  printf("%s: %llu WB_KEEP_EXCL left from the cycle before an abort note to 4 cycles after it\n", name,
         (unsigned long long)monitor.copies_near_rollback);
}

// Every fill must have been installed, and the run must have reached the
// paths it aims at
void check_coverage(Env& env, const Monitor& monitor, const char* name) {
  if (Log::get().stopped()) return;
  EXPECT(env, monitor.not_installed() == 0, "%s: %zu fills granted but never acknowledged:%s", name,
         monitor.not_installed(), monitor.waiting().c_str());
  uint64_t copies = 0;
  for (const auto& w : monitor.writebacks) copies += w.op == REQ_WB_KEEP_EXCL;
  EXPECT(env, monitor.installs > 0 && copies > 0, "%s: %llu installs and %llu clean copies, so the run missed its aim",
         name, (unsigned long long)monitor.installs, (unsigned long long)copies);
  EXPECT(env, env.ref.stats().commits[0] + env.ref.stats().commits[1] > 0 &&
                  env.ref.stats().aborts[0] + env.ref.stats().aborts[1] > 0,
         "%s: the threads did not both commit and abort", name);
  EXPECT(env, monitor.held_copy_faults == 0,
         "%s: %d WB_KEEP_EXCL left 1 or 2 cycles after an abort note, inside the %d-cycle hold after the rollback "
         "(first: %s)",
         name, monitor.held_copy_faults, kHoldWindow, monitor.first_held_copy.c_str());
}

// Armed while the traffic runs, so the upset may land before INJ_CTRL is
// read back
bool arm_state(Env& env) {
  env.apb_write(reg::kIrqStatus, reg::kIrqInjDone);
  env.apb_write(reg::kInjPos, reg::inj_pos(8, 8));
  env.apb_write(reg::kInjCtrl, reg::kInjArm | reg::inj_target(reg::kInjState) | reg::inj_flip(1));
  const uint32_t ctrl = read(env, reg::kInjCtrl);
  const uint32_t irq = read(env, reg::kIrqStatus);
  const bool armed = (ctrl & reg::kInjArm) || (irq & reg::kIrqInjDone);
  EXPECT(env, armed, "INJ_CTRL reads 0x%08x and IRQ_STATUS 0x%08x after arming", ctrl, irq);
  return armed;
}

// Stops the program and its pressure, then drains
void drain(Env& env, Program& program, Pressure& pressure) {
  program.stopping = true;
  pressure.release();
  env.run_until([&] { return program.drained(); }, kDrainCycles, "the programs to drain");
  env.run_until([&] { return env.home.idle(); }, kDrainCycles, "the fabric to go idle");
}

}  // namespace

// =============================================================================
// Held sets under random traffic
// =============================================================================
// Both threads run random programs over twelve lines in each of three sets:
// plain stores and loads, and transactions that store and load, nest,
// suspend, commit and abort. Tracked stores to dirty lines need clean copies,
// and stores wait in the store data buffer while both load ports read their
// bank, so installs into these sets keep finding their ways held. Writeback
// answers are held back and released, and snoops reach the lines, half of
// them lines with a fill or a writeback in flight. Every load is checked by
// the reference model, every grant must be followed by its COMP_ACK, no
// WB_KEEP_EXCL may leave within the rollback hold, and memory must end with
// the serial image. A hang is caught by the watchdog.
STV_TEST(stress_held_sets) {
  const char* name = "stress_held_sets";
  bring_up(env);
  const uint64_t cycles = env.opt.cycles_given ? env.opt.cycles : kRunCycles;
  env.watchdog = env.cycle() + cycles + kWatchdogPad;
  Monitor monitor(env);
  Program program(env, env.opt.seed * 7919 + 1, 0x81400000ull);
  Pressure pressure(env, program, monitor, env.opt.seed * 104729 + 3);
  env.per_cycle = [&](uint64_t c) {
    monitor.sample(c);
    program.step();
    pressure.step(c);
  };
  env.run(cycles);
  drain(env, program, pressure);
  const std::set<uint64_t> poisoned = check_memory(env, program, name);
  env.per_cycle = nullptr;
  print_figures(env, program, pressure, monitor, name);
  check_coverage(env, monitor, name);
  EXPECT(env, poisoned.empty(), "%s: %zu lines end with poisoned words in memory, and nothing was injected", name,
         poisoned.size());
}

// =============================================================================
// Marked copies under random traffic
// =============================================================================
// The traffic of stress_held_sets, with thread 1 now and then leaving its
// program for an episode. It makes line Y dirty with a plain store, reads it
// in a transaction and stores to it, so the store needs a clean copy, and a
// state-word parity upset is armed just before or just after the read. A
// random number of cycles after the store, the episode ends the transaction
// by TXABORT, by TXEND, or by a snoop of a line it read. Thread 0's traffic,
// the snoops and the held writeback answers go on meanwhile, so the upset
// may also land on another line. After each episode the error log is read.
// A line logged with STATE_PARITY must leave as a WB_FULL with every word
// poisoned, or answer a snoop with every word poisoned, and no WB_KEEP_EXCL of
// it may follow that WB_FULL before the line is filled again. A line whose
// flipped write was the invalidation of an SNP_INV is only counted, because
// the L1 then holds nothing of it to write back. That write is taken to be
// three cycles before irq_o rises for INJ_DONE, and the snoop answers within
// two cycles of it. A line that the fabric had left shared by two cycles after
// that write has only its valid bit of the three that vote, so it is taken as
// invalid and must leave neither a WB_FULL nor poisoned snoop data before its
// next fill. Poisoned words in memory at the end must belong to lines found in
// error.
STV_TEST(stress_marked_copies) {
  const char* name = "stress_marked_copies";
  bring_up(env);
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  env.apb_write(reg::kIrqEnable, reg::kIrqInjDone);
  const uint64_t cycles = env.opt.cycles_given ? env.opt.cycles : kRunCycles;
  env.watchdog = env.cycle() + cycles + kWatchdogPad;
  Monitor monitor(env);
  Program program(env, env.opt.seed * 7919 + 2, 0x81800000ull);
  Pressure pressure(env, program, monitor, env.opt.seed * 104729 + 4);
  Rng rng(env.opt.seed * 15485863 + 5);
  env.per_cycle = [&](uint64_t c) {
    monitor.sample(c);
    program.step();
    pressure.step(c);
  };
  const uint32_t parity_start = read(env, reg::cnt_err(reg::kStateParity));
  env.apb_write(reg::kErrStatus, 1);

  struct Mark {
    uint64_t line;
    uint64_t start;
    uint64_t cycle;
  };
  std::vector<Mark> marks;
  int episodes = 0;
  int flipped = 0;
  int unaddressed = 0;
  const char* kEnds[] = {"TXABORT", "TXEND", "snoop"};
  int ends[3] = {0, 0, 0};

  const uint64_t end = env.cycle() + cycles;
  uint64_t next_episode = env.cycle() + 1000;
  while (env.cycle() < end && !Log::get().stopped()) {
    env.tick();
    if (env.cycle() < next_episode) continue;
    next_episode = env.cycle() + 1500 + rng.below(1500);

    // Thread 1 leaves its program
    program.paused[1] = true;
    if (!env.run_until([&] { return env.core.idle(1) && !program.closing[1] && env.ref.thread(1).depth == 0; },
                       kDrainCycles, "thread 1 to finish its program"))
      break;
    program.scripted[1] = true;
    ++episodes;
    const uint64_t start = env.cycle();
    const uint64_t y = program.any_line();
    uint64_t z = program.any_line();
    while (line_of(z) == line_of(y)) z = program.any_line();
    const int how = int(rng.below(3));
    const bool at_read = rng.chance(0.5);
    const uint64_t tag = uint64_t(episodes) << 8;

    env.core.store(1, y + 8, 0x2600000000000000ull | tag);
    env.do_tx(1, OP_TXSTAT);
    env.do_tx(1, OP_TXBEGIN);
    if (how == 2) env.do_load(1, z);
    if (at_read && !arm_state(env)) break;
    env.do_load(1, y);
    if (!at_read && !arm_state(env)) break;
    OpP store = env.core.store(1, y, 0x5600000000000000ull | tag);
    env.run_until([&] { return store->accepted || env.ref.thread(1).doomed; }, 2000, "the tracked store to Y");
    env.run(rng.below(48));
    if (how == 2 && !env.ref.thread(1).doomed) {
      env.home.send_snoop_to_l1(SNP_INV, line_of(z), env.cycle());
      env.run_until([&] { return env.ref.thread(1).doomed; }, 4000, "the abort by the snoop of Z");
    }
    ++ends[how];
    const bool doomed = env.ref.thread(1).doomed;
    if (doomed || how != 1) {
      env.do_tx(1, OP_TXABORT);
    } else {
      env.do_tx(1, OP_TXEND);
    }
    env.run(100);

    // What the upset reached
    flipped += !(read(env, reg::kInjCtrl) & reg::kInjArm);
    env.apb_write(reg::kInjCtrl, 0);
    const uint32_t status = read(env, reg::kErrStatus);
    if ((status & 1) && ((status >> 4) & 15) == uint32_t(reg::kStateParity)) {
      if ((status >> 2) & 1)
        marks.push_back({line_of(err_addr(env)), start, env.cycle()});
      else
        ++unaddressed;
    }
    env.apb_write(reg::kErrStatus, 1);
    program.scripted[1] = false;
    program.paused[1] = false;
  }

  drain(env, program, pressure);
  const std::set<uint64_t> poisoned = check_memory(env, program, name);
  env.per_cycle = nullptr;
  const uint32_t events = read(env, reg::cnt_err(reg::kStateParity)) - parity_start;
  print_figures(env, program, pressure, monitor, name);
  printf("%s: %d episodes (%s %d, %s %d, %s %d), %d upsets written, %u STATE_PARITY events, %zu logged with a "
         "line, %d without\n",
         name, episodes, kEnds[0], ends[0], kEnds[1], ends[1], kEnds[2], ends[2], flipped, events, marks.size(),
         unaddressed);
  check_coverage(env, monitor, name);
  EXPECT(env, !marks.empty(), "%s: no line was logged with a state-word parity error, so the marked paths never ran",
         name);

  // Each logged line leaves poisoned, and no copy follows its WB_FULL
  // before the line is filled again
  int copies_after = 0;
  int copied_then_full = 0;
  int on_invalidated = 0;
  int taken_invalid = 0;
  std::set<uint64_t> explained;
  for (const Mark& m : marks) {
    explained.insert(m.line);

    // An upset carried by an SNP_INV's own state write lands on a line the
    // L1 no longer holds, so nothing is left to write back
    bool gone = false;
    auto range = monitor.invalidated.equal_range(m.line);
    for (auto it = range.first; it != range.second; ++it)
      for (uint64_t w : monitor.inject_writes)
        gone |= w >= m.start && w <= m.cycle && it->second >= w && it->second <= w + 2;
    if (gone) {
      ++on_invalidated;
      continue;
    }

    // A shared line is taken as invalid when its state word fails, so it
    // leaves nothing on the fabric before it is filled again
    uint64_t flipped_at = 0;
    for (uint64_t w : monitor.inject_writes)
      if (w >= m.start && w <= m.cycle) flipped_at = w;
    if (flipped_at && monitor.holding(m.line, flipped_at + 2) == Monitor::kShared) {
      ++taken_invalid;
      uint64_t refill = UINT64_MAX;
      auto grants = monitor.grants_by_line.equal_range(m.line);
      for (auto it = grants.first; it != grants.second; ++it)
        if (it->second > flipped_at + 2) refill = std::min(refill, it->second);
      for (const auto& w : monitor.writebacks)
        EXPECT(env, w.line != m.line || w.op != REQ_WB_FULL || w.sent <= flipped_at || w.sent >= refill,
               "%s: line 0x%llx was shared when its state word took the upset in cycle %llu, so it is taken as "
               "invalid, but it left as a WB_FULL in cycle %llu before a new fill",
               name, (unsigned long long)(m.line << kOffsetBits), (unsigned long long)flipped_at,
               (unsigned long long)w.sent);
      for (const auto& p : monitor.poisoned_snoops)
        EXPECT(env, p.first != m.line || p.second <= flipped_at || p.second >= refill,
               "%s: line 0x%llx was shared when its state word took the upset in cycle %llu, so it is taken as "
               "invalid, but it answered a snoop with poisoned data in cycle %llu before a new fill",
               name, (unsigned long long)(m.line << kOffsetBits), (unsigned long long)flipped_at,
               (unsigned long long)p.second);
      continue;
    }

    const Monitor::Writeback* full = nullptr;
    for (const auto& w : monitor.writebacks)
      if (w.line == m.line && w.op == REQ_WB_FULL && w.poison == 0xff && !full) full = &w;
    bool snooped = false;
    for (const auto& s : monitor.poisoned_snoops) snooped |= s.first == m.line;
    EXPECT(env, full || snooped,
           "%s: line 0x%llx was logged with STATE_PARITY by cycle %llu but never left as a WB_FULL or as snoop data "
           "with every word poisoned",
           name, (unsigned long long)(m.line << kOffsetBits), (unsigned long long)m.cycle);
    if (!full) continue;
    for (const auto& w : monitor.writebacks) {
      if (w.line != m.line || w.op != REQ_WB_KEEP_EXCL) continue;
      if (w.sent < full->sent && w.sent + 2000 > full->sent) ++copied_then_full;
      if (w.sent <= full->sent) continue;
      bool refilled = false;
      auto range = monitor.grants_by_line.equal_range(m.line);
      for (auto it = range.first; it != range.second; ++it) refilled |= it->second > full->sent && it->second < w.sent;
      if (!refilled) {
        ++copies_after;
        EXPECT(env, false, "%s: WB_KEEP_EXCL of line 0x%llx in cycle %llu followed its poisoned WB_FULL of cycle %llu "
                           "with no fill of the line between",
               name, (unsigned long long)(m.line << kOffsetBits), (unsigned long long)w.sent,
               (unsigned long long)full->sent);
      }
    }
  }
  int unexplained = 0;
  for (uint64_t line : poisoned) unexplained += !explained.count(line);
  printf("%s: %d logged lines with a WB_KEEP_EXCL in the 2,000 cycles before their poisoned WB_FULL, %d after it, %d "
         "logged lines whose upset came with a snoop's invalidation, %d shared when upset, %d poisoned lines not "
         "logged\n",
         name, copied_then_full, copies_after, on_invalidated, taken_invalid, unexplained);
  EXPECT(env, uint32_t(unexplained) <= events - uint32_t(marks.size()),
         "%s: %d lines end with poisoned words in memory, but only %u STATE_PARITY events were not logged with a line",
         name, unexplained, events - uint32_t(marks.size()));
}
