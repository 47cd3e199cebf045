// =============================================================================
// meet_a_scrub.cpp : scrubber against line users and busy banks
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <map>
#include <vector>

#include "case_tools.h"
#include "copy_steps.h"
#include "env.h"
#include "inject.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80c00000ull;
constexpr uint32_t kInterval = 2;
constexpr uint64_t kSweepLimit = 40000;
constexpr int kBoundCycles = 9;
constexpr int kFillLatency = 16;

// =============================================================================
// Scrubber timing from DATA_CE interrupts
// =============================================================================
// irq_o is watched for DATA_CE only. Each rise is taken and then cleared, so
// the next one can be seen.
class CeWatch {
 public:
  explicit CeWatch(Env& env) : env_(env) {}

  void sample(uint64_t cycle) {
    const bool irq = env_.out_.irq;
    if (irq && !last_ && !rise_) rise_ = cycle;
    last_ = irq;
  }

  // Cycle of the next rise, 0 if none came within the limit
  uint64_t next(uint64_t limit, const char* what) {
    env_.run_until([&] { return rise_ != 0; }, limit, what);
    const uint64_t rise = rise_;
    clear();
    return rise;
  }

  void clear() {
    env_.apb_write(reg::kIrqStatus, reg::kIrqCe);
    env_.apb_write(reg::kErrStatus, 1);
    rise_ = 0;
  }

 private:
  Env& env_;
  bool last_ = false;
  uint64_t rise_ = 0;
};

void fence(Env& env) {
  env.do_tx(0, OP_TXBEGIN);
  env.do_tx(0, OP_TXEND);
  env.wait_idle();
}

// A full store of `value` whose bank write takes one flipped data bit. The
// line must already be held dirty, so the flip lands in this write and not in
// an install.
bool store_with_ce(Env& env, uint64_t addr, uint64_t value) {
  if (!arm(env, reg::kInjData, 1, 5, 5)) return false;
  env.do_store(0, addr, value);
  if (!injected(env)) return false;
  fence(env);
  return !Log::get().stopped();
}

void scrub_on(Env& env, bool on) {
  env.apb_write(reg::kScrubInterval, kInterval);
  env.apb_write(reg::kCtrl, on ? 1 : 0);
}

}  // namespace

// =============================================================================
// Scrub read under loads on its bank
// =============================================================================
// R (set 0) and X (set 1) are dirty and hold a single-bit error in word 3,
// and H (set 3) is in the same bank half as X, so word 3 of X and of H share
// a bank. The scrubber reaches R and then X a fixed number of cycles later.
// That distance is measured quiet, then with both load ports reading word 3
// of H in every cycle, then quiet again. Each scrub read is granted within 9
// cycles of its first refusal, so the loaded distance may exceed the quiet
// one by 9 cycles at most.
STV_TEST(meet_a_scrub_read_bound) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  scrub_on(env, false);
  env.apb_write(reg::kIrqEnable, reg::kIrqCe);

  const uint64_t r_word = kBase + 3 * 8;
  const uint64_t x_word = kBase + kLineBytes + 3 * 8;
  const uint64_t hot = kBase + 3 * kLineBytes + 3 * 8;
  env.do_store(0, r_word, 0x1000);
  env.do_store(0, x_word, 0x2000);
  env.do_load(1, hot);
  fence(env);

  CeWatch ce(env);
  bool hammer = false;
  uint64_t replays_in_window = 0;
  uint64_t window_open = 0;
  env.per_cycle = [&](uint64_t cycle) {
    ce.sample(cycle);
    for (int t = 0; t < 2; ++t)
      if (hammer && env.core.queued(t) < 2) env.core.load(t, hot, SIZE_8, t);
  };
  auto chained = env.core.on_load_rsp;
  env.core.on_load_rsp = [&](uint64_t c, const OpP& op) {
    chained(c, op);
    if (window_open && op->ld_rsp.status == LD_REPLAY && op->ld.addr == hot) ++replays_in_window;
  };

  // First report of R, which places the sweep
  if (!store_with_ce(env, r_word, 0x1100)) return;
  ce.clear();
  scrub_on(env, true);
  const uint64_t placed = ce.next(kSweepLimit, "the scrubber to report R");
  env.run(400);

  // One measurement: both errors are placed behind the sweep, and the
  // distance from R's report to X's report is returned
  uint64_t sweep = 0;
  auto distance = [&](bool loads, uint64_t tag) -> int64_t {
    if (!store_with_ce(env, r_word, 0x1200 | tag)) return -1;
    if (!store_with_ce(env, x_word, 0x2200 | tag)) return -1;
    const uint32_t ce0 = read(env, reg::cnt_err(reg::kDataCe));
    hammer = loads;
    const uint64_t at_r = ce.next(kSweepLimit, "the scrubber to report R");
    window_open = at_r;
    const uint64_t at_x = ce.next(kSweepLimit, "the scrubber to report X");
    window_open = 0;
    hammer = false;
    env.run_until([&] { return env.core.idle(0) && env.core.idle(1); }, 2000, "the loads on the bank to finish");
    const uint32_t counted = read(env, reg::cnt_err(reg::kDataCe)) - ce0;
    EXPECT(env, counted == 2, "DATA_CE rose by %u over one sweep of R and X, 2 expected", counted);
    if (!sweep && at_r) sweep = at_r - placed;
    env.run(400);
    return at_r && at_x ? int64_t(at_x - at_r) : -1;
  };

  const int64_t quiet = distance(false, 1);
  const int64_t loaded = distance(true, 2);
  const int64_t quiet_again = distance(false, 3);
  env.per_cycle = nullptr;
  env.core.on_load_rsp = chained;
  scrub_on(env, false);
  env.wait_idle();

  printf("meet_a_scrub_read_bound: sweep of %llu cycles, R to X %lld cycles quiet, %lld with two loads per "
         "cycle on X's word-3 bank, %lld quiet again, %llu loads of H replayed between the two reports\n",
         (unsigned long long)sweep, (long long)quiet, (long long)loaded, (long long)quiet_again,
         (unsigned long long)replays_in_window);
  EXPECT(env, quiet > 0 && loaded > 0 && quiet_again > 0, "a report of R or X was missing");
  EXPECT(env, quiet == quiet_again, "the quiet distance changed from %lld to %lld cycles, so it is no reference",
         (long long)quiet, (long long)quiet_again);
  EXPECT(env, loaded <= quiet + kBoundCycles,
         "X was reported %lld cycles later with loads on its bank, %d at most", (long long)(loaded - quiet),
         kBoundCycles);
  EXPECT(env, replays_in_window >= 1,
         "no load of H returned LD_REPLAY between the reports, so the scrub read never took the bank");
}

// =============================================================================
// Scrubber and another user of the line
// =============================================================================
// X is dirty with a single-bit error in word 2. Its report by the scrubber
// places the sweep, the error is put back, and the next report is predicted
// one sweep later. Another user of X is then placed from 20 cycles before
// that report to 6 cycles after it: a snoop (SNP_INV or SNP_SHARED), a clean
// copy for a tracked store, an eviction by fills into the set, which also
// installs another line in X's way, or a full store to word 2. Whoever acts,
// the data leaving the L1 and the data held afterwards must be the stored
// value, never the flipped one, and the full store's value must not be
// overwritten by a late corrected word. In the last group X is invalidated
// without error before the visit and filled again around it, and no error
// may be counted.
STV_TEST(meet_a_scrub_line_users) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  scrub_on(env, false);
  env.apb_write(reg::kIrqEnable, reg::kIrqCe);
  env.home.config().latency_min = kFillLatency;
  env.home.config().latency_max = kFillLatency;

  const uint64_t line = kBase + 0x2000 + 5 * kLineBytes;
  const uint64_t word = line + 2 * 8;
  PortWatch watch(env);
  CeWatch ce(env);

  // Snoop answer data of the line
  uint64_t snoop_sent = 0;
  int snoop_id = -1;
  int snoop_beats = 0;
  uint64_t snoop_word = 0;
  uint8_t snoop_poison = 0;
  watch.each_cycle = [&](uint64_t cycle) {
    ce.sample(cycle);
    const DutInputs& in = env.in_;
    const DutOutputs& out = env.out_;
    if (in.snp_valid && in.snp.line == line_of(line)) {
      snoop_sent = cycle;
      snoop_id = in.snp.id;
    }
    if (out.wdat_valid && out.wdat.snoop && out.wdat.id == snoop_id && snoop_sent) {
      if (out.wdat.beat == 0) {
        snoop_word = out.wdat.data.word[2];
        snoop_poison |= out.wdat.data.poison;
      }
      ++snoop_beats;
    }
  };

  enum User { kSnoopInv, kSnoopShared, kCopy, kEvict, kStore, kInstall, kUsers };
  const char* names[kUsers] = {"SNP_INV", "SNP_SHARED", "clean copy", "eviction", "store", "install"};
  int reached[kUsers] = {0, 0, 0, 0, 0, 0};
  int rounds[kUsers] = {0, 0, 0, 0, 0, 0};

  // Cycles from a user's first request to the action seen on the fabric,
  // taken from the previous round because the fills of an eviction queue
  // behind each other in the set
  int64_t lead[kUsers] = {0, 0, 12, 60, 0, kFillLatency + 8};
  std::map<int, int> distances[kUsers];

  // Sweep length
  env.do_store(0, line, 0x11);
  fence(env);
  if (!store_with_ce(env, word, 0x2222)) return;
  ce.clear();
  scrub_on(env, true);
  const uint64_t first = ce.next(kSweepLimit, "the first report of X");
  env.run(200);
  if (!store_with_ce(env, word, 0x2223)) return;
  const uint64_t second = ce.next(kSweepLimit, "the second report of X");
  const uint64_t sweep = second - first;
  EXPECT(env, sweep > 1000, "the sweep takes %llu cycles, too short to place an error behind it",
         (unsigned long long)sweep);
  if (Log::get().stopped()) return;

  int round = 0;
  for (int user = 0; user < kUsers; ++user) {
    for (int offset = -20; offset <= 6 && !Log::get().stopped(); offset += 2, ++round) {
      const uint64_t value = 0x5300000000000000ull | (uint64_t(round) << 8) | uint64_t(user);
      const uint64_t later = 0x5400000000000000ull | (uint64_t(round) << 8) | uint64_t(user);

      // Place the sweep on X where it now lies
      env.do_store(0, line, 0x100 + uint64_t(round));
      fence(env);
      if (!store_with_ce(env, word, value ^ 1)) return;
      const uint64_t placed = ce.next(kSweepLimit, "the placing report of X");
      env.run(200);
      uint32_t ce_before = 0;
      uint32_t ue_before = 0;
      if (user == kInstall) {
        // X leaves clean and without error, so that the scrubber finds its
        // way empty and the fill then lands in it
        env.do_store(0, word, value);
        fence(env);
        env.home.send_snoop_to_l1(SNP_INV, line_of(line), env.cycle());
        env.wait_idle();
        ce_before = read(env, reg::cnt_err(reg::kDataCe));
        ue_before = read(env, reg::cnt_err(reg::kDataUe));
      } else if (!store_with_ce(env, word, value)) {
        return;
      }
      const uint64_t visit = placed + sweep;
      if (int64_t(env.cycle()) + 40 + lead[user] >= int64_t(visit)) {
        STV_FAIL(env.cycle(), "round %d: the error was put back too late for the predicted report", round);
        return;
      }

      snoop_sent = 0;
      snoop_id = -1;
      snoop_beats = 0;
      snoop_poison = 0;
      const uint64_t from = env.cycle();
      const int64_t aim = int64_t(visit) + offset;
      uint64_t met = 0;
      OpP store;
      OpP commit;
      if (user == kCopy) env.do_tx(1, OP_TXBEGIN);
      env.run(uint64_t(aim - lead[user] - int64_t(env.cycle())));
      const uint64_t issued = env.cycle();
      if (user == kEvict) {
        std::vector<OpP> fills;
        for (int k = 1; k <= kWays; ++k)
          fills.push_back(env.core.load(1, line + kWayStride * uint64_t(8 * round + k) + 8));
        env.run_until([&] { return all_done(fills); }, 4000, "the fills into X's set");
        met = watch.first(REQ_WB_FULL, line_of(line), from);
      } else if (user == kSnoopInv || user == kSnoopShared) {
        env.home.send_snoop_to_l1(user == kSnoopInv ? SNP_INV : SNP_SHARED, line_of(line), env.cycle());
        met = env.cycle();
        env.run_until([&] { return snoop_beats >= 2; }, 2000, "the snoop data");
      } else if (user == kCopy) {
        store = env.core.store(1, line + 5 * 8, later);
        env.run_until([&] { return watch.first(REQ_WB_KEEP_EXCL, line_of(line), from) != 0; }, 2000,
                      "the clean copy of X");
        met = watch.first(REQ_WB_KEEP_EXCL, line_of(line), from);
        env.wait(store);
        commit = env.do_tx(1, OP_TXEND);
      } else if (user == kInstall) {
        OpP fill = env.core.load(1, word);
        env.wait(fill);
        met = watch.granted(line_of(line), from);
      } else {
        store = env.core.store(1, word, later);
        env.wait(store);
        met = store->accept_cycle;
      }
      if (met) lead[user] = int64_t(met - issued);
      env.wait_idle();
      env.run(200);
      env.wait_idle();
      ce.clear();
      if (Log::get().stopped()) break;

      ++rounds[user];
      const int64_t distance = met ? int64_t(met) - int64_t(visit) : 9999;
      ++distances[user][int(distance)];
      reached[user] += std::llabs(distance) <= 8;

      const LineData& memory = env.home.memory(line_of(line));
      if (user == kSnoopInv || user == kSnoopShared) {
        EXPECT(env, snoop_word == value && !(snoop_poison & 4),
               "round %d (%s, offset %d): the snoop carried word 2 as 0x%llx poison 0x%x, 0x%llx expected", round,
               names[user], offset, (unsigned long long)snoop_word, snoop_poison, (unsigned long long)value);
      } else if (user == kCopy || user == kEvict) {
        EXPECT(env, met != 0, "round %d (%s, offset %d): X was not written back", round, names[user], offset);
        EXPECT(env, memory.word[2] == value && !(memory.poison & 4),
               "round %d (%s, offset %d): memory holds word 2 as 0x%llx poison 0x%x, 0x%llx expected", round,
               names[user], offset, (unsigned long long)memory.word[2], memory.poison, (unsigned long long)value);
      }
      if (user == kInstall) {
        const uint32_t ce_rise = read(env, reg::cnt_err(reg::kDataCe)) - ce_before;
        const uint32_t ue_rise = read(env, reg::cnt_err(reg::kDataUe)) - ue_before;
        EXPECT(env, ce_rise == 0 && ue_rise == 0,
               "round %d (install, offset %d): DATA_CE rose by %u and DATA_UE by %u with no error in X", round,
               offset, ce_rise, ue_rise);
      }
      if (user == kCopy)
        EXPECT(env, commit && commit->tx_rsp.status == TX_OK, "round %d (clean copy, offset %d): TXEND gave %d",
               round, offset, commit ? commit->tx_rsp.status : -1);
      const uint64_t expected = user == kStore ? later : value;
      OpP check = env.do_load(1, word);
      EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == expected,
             "round %d (%s, offset %d): word 2 reads %s 0x%llx, 0x%llx expected", round, names[user], offset,
             status_name(check->ld_rsp.status), (unsigned long long)check->ld_rsp.data,
             (unsigned long long)expected);
      env.wait_idle();
    }
  }
  scrub_on(env, false);

  printf("meet_a_scrub_line_users: sweep of %llu cycles\n", (unsigned long long)sweep);
  for (int user = 0; user < kUsers; ++user) {
    printf("  %-10s %2d rounds, %2d within 8 cycles of the predicted report, distances", names[user], rounds[user],
           reached[user]);
    for (const auto& d : distances[user]) printf(" %d(x%d)", d.first, d.second);
    printf("\n");
  }
  printf("  the harness sees the scrubber only through DATA_CE, so whether it held the line when the other user "
         "came is not shown\n");
  for (int user = 0; user < kUsers; ++user)
    EXPECT(env, reached[user] >= 1, "no %s came within 8 cycles of the predicted scrubber report", names[user]);
}
