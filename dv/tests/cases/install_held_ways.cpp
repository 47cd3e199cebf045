// =============================================================================
// install_held_ways.cpp : installs into a set whose every way is held
// =============================================================================
#include <algorithm>
#include <string>
#include <vector>

#include "copy_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase         = 0x80C00000ull;
constexpr uint64_t kHot          = kBase + 0x1f80 + 3 * 8;  // bank 3, set 126
constexpr uint64_t kOtherSet     = kBase + 0x1e00;          // set 120, never filled
constexpr uint64_t kWbBase       = kBase + 0x100000 + 0x400;
constexpr uint64_t kWbBase2      = kBase + 0x200000 + 0x400;
constexpr uint64_t kStoredWord   = 3 * 8;                   // bank 3 in the even sets
constexpr uint32_t kLongTimeout  = 0xffff;
constexpr int      kLatency      = 20;
constexpr uint64_t kStarve       = 20000;
constexpr uint64_t kHoldCopies   = 400;
constexpr uint64_t kDrain        = 200;
constexpr uint64_t kNever        = ~uint64_t(0);

// The specification gives no bound on an install's wait for a victim, so
// this limit only turns a hang into a failure
constexpr uint64_t kHang         = 10000;

enum Set { kQuiet = 0, kLoads = 1, kStores = 2, kCopies = 3, kPartial = 4, kWriteSet = 5, kSweep = 16 };
constexpr int kSweepRounds = 20;

uint64_t way_line(int set, int way) { return kBase + 2 * kLineBytes * uint64_t(set) + kWayStride * uint64_t(way); }
uint64_t miss_line(int set) { return way_line(set, kWays); }

std::string cycles(uint64_t n) { return n == kNever ? std::string("never") : std::to_string(n) + " cycles"; }

// =============================================================================
// Core streams
// =============================================================================
// Thread 0 reads the hot word on both load ports whenever they are free, so
// bank 3 of the even sets is never left to the store data buffer, or reads
// words 3 and 4 in turn to keep banks 3 and 4 busy. Each thread stores a new
// value to its words in turn whenever the store port is free.
struct Streams {
  Env& env;
  bool loads = false;
  bool stores = false;
  bool two_banks = false;
  std::vector<uint64_t> words[2];
  size_t next[2] = {0, 0};
  uint64_t stored = 0;
  uint64_t tag = 0;
  uint8_t mask = 0xff;
  int toggle = 0;

  explicit Streams(Env& e) : env(e) {
    env.core.stream = [this](int t, bool store) -> OpP {
      if (!store) {
        if (!loads || t != 0) return nullptr;
        return env.core.load(0, two_banks && (++toggle & 1) ? kHot + 8 : kHot);
      }
      if (!stores || words[t].empty()) return nullptr;
      const uint64_t word = words[t][next[t]++ % words[t].size()];
      return env.core.store(t, word, 0x7700000000000000ull | tag | ++stored, mask);
    };
  }
  ~Streams() { env.core.stream = nullptr; }

  void stop_stores() {
    stores = false;
    env.run_until([&] { return env.core.queued(0) == 0 && env.core.queued(1) == 0; }, 2000, "the stream to stop");
  }
  void stop_loads() {
    loads = false;
    env.run_until([&] { return env.core.loads_in_flight(0) == 0 && env.core.queued(0) == 0; }, 2000,
                  "the loads on the hot bank to finish");
  }
};

// Every way of the set filled by a store miss, so each line is dirty
void fill_set(Env& env, int set) {
  for (int way = 0; way < kWays; ++way)
    env.do_store(1, way_line(set, way) + kStoredWord, 0x1100000000000000ull | uint64_t(set) << 40 | uint64_t(way));
  env.do_tx(1, OP_TXSTAT);
  env.wait_idle();
}

// Victims of the set, as dirty writebacks of its lines
std::string victims(const WritebackLog& log, int set, uint64_t from) {
  std::string names;
  for (int way = 0; way < kWays; ++way) {
    const WritebackLog::Entry* sent = log.first(REQ_WB_FULL, line_of(way_line(set, way)), from);
    if (!sent) continue;
    names += (names.empty() ? "L" : ", L") + std::to_string(way) + " in cycle " + std::to_string(sent->sent);
  }
  return names.empty() ? std::string("none") : names;
}

// Sixteen dirty lines from `base`, one per set, whose copies for thread 0
// take every writeback entry while their RSP_COMP is held
void fill_writeback_buffer(Env& env, WritebackLog& log, uint64_t base) {
  for (int k = 0; k < kWbEntries; ++k)
    env.do_store(0, base + kLineBytes * uint64_t(k), 0x2200000000000000ull | uint64_t(k));
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
  hold_writebacks(env);
  env.do_tx(0, OP_TXBEGIN);
  for (int k = 0; k < kWbEntries; ++k)
    env.core.store(0, base + kLineBytes * uint64_t(k) + 8, 0x3300000000000000ull | uint64_t(k));
  env.run_until([&] { return log.outstanding() == kWbEntries; }, 4000, "a full writeback buffer");
  OpP end = env.do_tx(0, OP_TXEND);
  EXPECT(env, end->tx_rsp.status == TX_OK, "thread 0's sixteen copies ended with %d", end->tx_rsp.status);
}

// Thread 1's tracked store to dirty L6 starts a copy that waits for a
// writeback entry, and thread 0's tracked store to dirty L7 waits behind it.
// A snoop of Z, which thread 1 has read, then aborts thread 1, so its store
// is dropped while the copy goes on. Thread 0 stays in its transaction.
OpP hold_two_copies(Env& env, int set, uint64_t z) {
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(1, z);
  OpP store6 = env.core.store(1, way_line(set, 6), 0x5500000000000000ull);
  env.run_until([&] { return store6->accepted; }, 200, "the tracked store to L6");
  env.run(20);
  env.do_tx(0, OP_TXBEGIN);
  OpP store7 = env.core.store(0, way_line(set, 7), 0x6600000000000000ull);
  env.run_until([&] { return store7->accepted; }, 200, "the tracked store to L7");
  env.run(20);
  env.home.send_snoop_to_l1(SNP_INV, line_of(z), env.cycle());
  env.run_until([&] { return env.ref.thread(1).doomed; }, 400, "the abort of thread 1 by the snoop of Z");
  OpP abort = env.do_tx(1, OP_TXABORT);
  EXPECT(env, abort->tx_rsp.status == TX_ABORTED, "thread 1's TXABORT answered %d", abort->tx_rsp.status);
  return store7;
}

void check_load(Env& env, const OpP& load, const char* what) {
  const uint64_t want = env.serial.committed(load->ld.addr);
  EXPECT(env, load->done && load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
         "%s of 0x%llx returned %s 0x%llx, 0x%llx expected", what, (unsigned long long)load->ld.addr,
         load->done ? status_name(load->ld_rsp.status) : "nothing", (unsigned long long)load->ld_rsp.data,
         (unsigned long long)want);
}

// Every line of the set and its miss line read back, then snooped out to
// memory, against the serial image
void check_set(Env& env, int set, const char* label) {
  if (Log::get().stopped()) return;
  for (int thread : {0, 1}) env.do_tx(thread, OP_TXSTAT);
  env.wait_idle();
  for (int way = 0; way <= kWays; ++way) {
    OpP load = env.do_load(0, way_line(set, way) + kStoredWord);
    check_load(env, load, label);
  }
  for (int way = 0; way <= kWays; ++way) env.home.send_snoop_to_l1(SNP_INV, line_of(way_line(set, way)), env.cycle());
  env.wait_idle(10000);
  for (int way = 0; way <= kWays; ++way) {
    const uint64_t line = way_line(set, way);
    for (int word = 0; word < kLineWords; ++word) {
      const uint64_t want = env.serial.committed(line + 8 * uint64_t(word));
      const uint64_t got = env.home.memory(line_of(line)).word[word];
      EXPECT(env, got == want, "%s: memory word %d of L%d (0x%llx) holds 0x%llx, 0x%llx expected", label, word, way,
             (unsigned long long)line, (unsigned long long)got, (unsigned long long)want);
    }
  }
}

// Last fill beat to the answer of the load waiting on it
uint64_t fill_to_answer(PortWatch& watch, const OpP& miss, uint64_t from) {
  const uint64_t filled = watch.granted(line_of(miss->ld.addr), from);
  return miss->done && filled ? miss->done_cycle - filled : kNever;
}

}  // namespace

// Every line of a set is dirty, and a ninth line of the set misses. Without
// other traffic, and then with thread 0 reading the hot word on both load
// ports, the time from the last fill beat to the load's answer is the base.
//
// Eight stores: the fill is held, thread 1 stores to word 3 of each line
// while the loads keep bank 3 from the store data buffer, and the fill is
// released a swept number of cycles after the first store, with full and
// partial words. An install that finds every way with a buffer entry waits
// for the first entry to be written, so its answer comes later than the base.
//
// Store streams: both threads store to word 3 of the eight lines in turn
// whenever the store port is free, and the miss is asked for once the stream
// runs. The stream goes on until the install has been done or for 20,000
// cycles after the fill. An install still waiting then has been starved by
// the core alone. The stream then stops, and the install must follow.
//
// Write-set ways: L6 and L7 are dirty and L0 to L5 clean. Sixteen copies take
// every writeback entry and their RSP_COMP is held, with FAB_TIMEOUT raised so
// that nothing is resent. Thread 1's tracked store to L6 starts a copy, which
// waits for an entry, and thread 0's tracked store to L7 waits behind it. A
// snoop of a line thread 1 has read aborts it, so the started copy goes on
// while thread 1 is free again. Thread 1 then stores to words 3 and 4 of L0
// to L5 in a transaction, with banks 3 and 4 kept busy, so the buffer can hold
// two entries of a line. A way freed there has W set and leaves for the victim
// buffer, so the install needs no writeback entry. The install must be done
// within 20,000 cycles of its fill, and before the writebacks are answered.
//
// Copies: as above, but every line is dirty and thread 1 stores to word 3 of
// L0 to L5 outside a transaction. A freed way is dirty and needs a writeback
// entry, so the install must wait while the writebacks are held, also after
// the stores stop. Meanwhile a second miss into the set takes the other
// install entry, and a miss into a set with invalid ways follows, which needs
// neither a victim nor a writeback entry and must be installed while the
// writebacks are still held. Once they are answered every install must
// complete, L6 and L7 must leave first as their copies with the data they
// held, and nothing stored may be lost.
//
// Every load is checked against the reference model, and at the end of each
// part every line of the set is read and snooped out to memory and compared
// with the serial image.
STV_TEST(install_held_ways) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  Streams streams(env);
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.do_load(0, kHot);
  env.wait_idle();

  // Bases
  uint64_t base[2] = {kNever, kNever};
  for (int set : {kQuiet, kLoads}) {
    fill_set(env, set);
    if (set == kLoads) {
      streams.loads = true;
      env.run(20);
    }
    const uint64_t from = env.cycle();
    OpP miss = env.core.load(1, miss_line(set) + kStoredWord);
    env.run_until([&] { return miss->done; }, kHang, "the load of the base miss");
    base[set] = fill_to_answer(watch, miss, from);
    check_load(env, miss, "the base miss");
    if (set == kLoads) streams.stop_loads();
    env.wait_idle();
  }
  printf("install_held_ways: base fill to answer %s without traffic, %s with loads on bank 3\n",
         cycles(base[kQuiet]).c_str(), cycles(base[kLoads]).c_str());
  if (Log::get().stopped()) return;

  // Eight stores against a held fill, released a swept number of cycles after
  // the first store
  uint64_t longest[2] = {0, 0};
  int set = kSweep;
  for (int partial : {0, 1}) {
    const uint8_t mask = partial ? 0x0f : 0xff;
    for (int delay = 0; delay < kSweepRounds && !Log::get().stopped(); ++delay, ++set) {
      fill_set(env, set);
      streams.loads = true;
      env.run(20);
      const uint64_t from = env.cycle();
      env.home.answer_rule = [](int, int op, bool) {
        return op == REQ_RD_SHARED ? int(ANSWER_HOLD) : int(ANSWER_SEND);
      };
      OpP miss = env.core.load(1, miss_line(set) + kStoredWord);
      auto held = [&] {
        for (int id = 0; id < kMshrs; ++id)
          if (env.home.held_answers(id)) return id;
        return -1;
      };
      env.run_until([&] { return held() >= 0; }, kHang, "the held answer of the miss");
      const int id = held();
      env.home.answer_rule = nullptr;
      std::vector<OpP> stores;
      for (int way = 0; way < kWays; ++way)
        stores.push_back(env.core.store(1, way_line(set, way) + kStoredWord,
                                        0x4400000000000000ull | uint64_t(set) << 40 | uint64_t(way), mask));
      env.run_until([&] { return stores.front()->accepted; }, 200, "the first of the eight stores");
      env.run(uint64_t(delay));
      env.home.release_answers(id);
      env.run_until([&] { return miss->done; }, kHang, "the install beside the eight stores");
      const uint64_t took = fill_to_answer(watch, miss, from);
      if (took != kNever && took > base[kLoads]) longest[partial] = std::max(longest[partial], took - base[kLoads]);
      check_load(env, miss, "the load waiting on the fill beside the eight stores");
      streams.stop_loads();
      env.wait_idle();
      printf("install_held_ways: %s stores, fill released %2d cycles after the first (last %llu after it): fill to "
             "answer %s, victims %s\n",
             partial ? "partial" : "full", delay,
             (unsigned long long)(stores.back()->accept_cycle - stores.front()->accept_cycle), cycles(took).c_str(),
             victims(log, set, from).c_str());
      check_set(env, set, "eight stores");
    }
  }
  printf("install_held_ways: longest wait beyond the base with loads, eight stores held: %llu cycles full words, "
         "%llu cycles partial words\n",
         (unsigned long long)longest[0], (unsigned long long)longest[1]);
  EXPECT(env, longest[0] + longest[1] > 0,
         "no install beside the eight stores answered later than the base, so none found every way held");
  if (Log::get().stopped()) return;

  // Store streams, full and partial words
  auto stream_round = [&](int set, uint8_t mask, const char* label) {
    fill_set(env, set);
    for (int way = 0; way < kWays; ++way) streams.words[way % 2].push_back(way_line(set, way) + kStoredWord);
    streams.tag = uint64_t(set) << 40;
    streams.mask = mask;
    streams.loads = true;
    env.run(20);
    streams.stores = true;
    env.run(40);
    const uint64_t from = env.cycle();
    const uint64_t stored0 = env.core.stores_accepted;
    const uint64_t replayed0 = env.core.loads_replayed;
    OpP miss = env.core.load(1, miss_line(set) + kStoredWord);
    env.run_until([&] { return watch.granted(line_of(miss_line(set)), from) != 0; }, kHang, "the fill of the miss");
    const uint64_t filled = watch.granted(line_of(miss_line(set)), from);
    env.run_until([&] { return miss->done || env.cycle() >= filled + kStarve; }, kStarve + 1,
                  "the install under the store stream");
    const bool starved = !miss->done;
    const uint64_t stopped = env.cycle();
    const uint64_t during = env.core.stores_accepted - stored0;
    const uint64_t replays = env.core.loads_replayed - replayed0;
    streams.stop_stores();
    env.run_until([&] { return miss->done; }, kHang, "the install after the store stream stopped");
    streams.stop_loads();
    env.wait_idle();
    const std::string names = victims(log, set, from);
    const uint64_t took = fill_to_answer(watch, miss, from);
    std::string when = "answered while the stream ran";
    if (starved)
      when = miss->done ? "answered " + cycles(miss->done_cycle - stopped) + " after the stream stopped"
                        : "never answered";
    printf("install_held_ways: %s store stream: fill to answer %s, %s; %llu stores accepted and %llu hot loads "
           "replayed from the miss to the %s; victims %s\n",
           label, cycles(took).c_str(), when.c_str(), (unsigned long long)during, (unsigned long long)replays,
           starved ? "stream's end" : "answer", names.c_str());
    EXPECT(env, !starved,
           "%s stores: the install into a set whose eight ways took store data buffer entries in turn was not done "
           "within %llu cycles of its fill while %llu stores were accepted",
           label, (unsigned long long)kStarve, (unsigned long long)during);
    check_load(env, miss, "the load waiting on the fill under the store stream");
    check_set(env, set, label);
    streams.words[0].clear();
    streams.words[1].clear();
    streams.mask = 0xff;
  };
  stream_round(kStores, 0xff, "full-word");
  if (Log::get().stopped()) return;
  stream_round(kPartial, 0x0f, "partial-word");
  if (Log::get().stopped()) return;

  // Write-set ways
  {
    const int set = kWriteSet;
    const uint64_t z = kBase + 0x1e80;
    env.apb_write(reg::kFabTimeout, kLongTimeout);
    env.home.config().fab_timeout = kLongTimeout;
    for (int way = 0; way < 6; ++way) env.do_load(1, way_line(set, way) + kStoredWord);
    for (int way = 6; way < kWays; ++way)
      env.do_store(1, way_line(set, way) + kStoredWord, 0x1100000000000000ull | uint64_t(way));
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    fill_writeback_buffer(env, log, kWbBase2);
    OpP store7 = hold_two_copies(env, set, z);

    // Thread 1's tracked stores to clean L0 to L5 need no copy
    env.do_tx(1, OP_TXBEGIN);
    for (int word = 0; word < 2; ++word)
      for (int way = 0; way < 6; ++way)
        streams.words[1].push_back(way_line(set, way) + kStoredWord + 8 * uint64_t(word));
    streams.two_banks = true;
    streams.tag = uint64_t(set) << 40;
    streams.loads = true;
    env.run(20);
    streams.stores = true;
    env.run(40);
    const uint64_t asked = env.cycle();
    const uint64_t stored0 = env.core.stores_accepted;
    OpP miss = env.core.load(1, miss_line(set) + kStoredWord);
    env.run_until([&] { return watch.granted(line_of(miss_line(set)), asked) != 0; }, kHang, "the fill of the miss");
    const uint64_t filled = watch.granted(line_of(miss_line(set)), asked);
    env.run_until([&] { return miss->done || env.cycle() >= filled + kStarve; }, kStarve + 1,
                  "the install under the tracked store stream");
    const bool held_all = !miss->done;
    const uint64_t during = env.core.stores_accepted - stored0;
    const uint64_t stopped = env.cycle();
    streams.stop_stores();
    env.run_until([&] { return miss->done || env.cycle() >= stopped + kDrain; }, kDrain + 2000,
                  "the install after the tracked stores stopped");
    const bool before_release = miss->done;
    streams.stop_loads();
    release_writebacks(env);
    env.run_until([&] { return miss->done; }, kHang, "the install after the writebacks were answered");
    env.wait(store7, kHang);
    OpP commit0 = env.do_tx(0, OP_TXEND);
    OpP commit1 = env.do_tx(1, OP_TXEND);
    env.wait_idle(20000);
    env.apb_write(reg::kFabTimeout, reg::kFabTimeoutReset);
    env.home.config().fab_timeout = reg::kFabTimeoutReset;

    printf("install_held_ways: write-set ways: %llu tracked stores over %llu cycles after the fill, fill to answer "
           "%s, install %s%s\n",
           (unsigned long long)during, (unsigned long long)(stopped - filled),
           cycles(fill_to_answer(watch, miss, asked)).c_str(),
           held_all ? "waiting throughout the stores" : "done during the stores",
           before_release ? ", before the writebacks were answered" : ", not done before the writebacks were answered");
    EXPECT(env, !held_all,
           "write-set ways: the install was not done within %llu cycles of its fill while %llu tracked stores held the "
           "ways beside two copies",
           (unsigned long long)kStarve, (unsigned long long)during);
    EXPECT(env, before_release,
           "the install waited for the writebacks to be answered although a write-set victim needs no writeback "
           "entry");
    check_load(env, miss, "the load waiting on the fill beside the write-set ways");
    EXPECT(env, commit0->tx_rsp.status == TX_OK && commit1->tx_rsp.status == TX_OK,
           "the transactions ended with %d cause %s and %d cause %s", commit0->tx_rsp.status,
           cause_name(commit0->tx_rsp.cause), commit1->tx_rsp.status, cause_name(commit1->tx_rsp.cause));
    check_set(env, set, "write-set ways");
  }
  if (Log::get().stopped()) return;

  // Copies
  {
    const int set = kCopies;
    const uint64_t z = kBase + 0x1f00;
    fill_set(env, set);
    const uint64_t from = env.cycle();
    fill_writeback_buffer(env, log, kWbBase);
    const uint64_t l6 = way_line(set, 6);
    const uint64_t l7 = way_line(set, 7);
    uint64_t image[2][kLineWords];
    for (int word = 0; word < kLineWords; ++word) {
      image[0][word] = env.serial.committed(l6 + 8 * uint64_t(word));
      image[1][word] = env.serial.committed(l7 + 8 * uint64_t(word));
    }
    OpP store7 = hold_two_copies(env, set, z);

    // Thread 1 stores to L0 to L5 while the loads hold bank 3
    for (int way = 0; way < 6; ++way) streams.words[1].push_back(way_line(set, way) + kStoredWord);
    streams.tag = uint64_t(set) << 40;
    streams.loads = true;
    env.run(20);
    streams.stores = true;
    env.run(40);
    const uint64_t asked = env.cycle();
    OpP miss = env.core.load(1, miss_line(set) + kStoredWord);
    env.run_until([&] { return watch.granted(line_of(miss_line(set)), asked) != 0; }, kHang, "the fill of the miss");
    const uint64_t filled = watch.granted(line_of(miss_line(set)), asked);
    env.run_until([&] { return miss->done || env.cycle() >= filled + kHoldCopies / 2; }, kHoldCopies / 2 + 1,
                  "the store stream before the other misses");

    // A second miss into the set takes the other install entry, then a miss
    // into a set with invalid ways
    const uint64_t other_from = env.cycle();
    OpP second = env.core.load(1, way_line(set, kWays + 1) + kStoredWord);
    env.run(4);
    OpP other = env.core.load(1, kOtherSet + kStoredWord);
    env.run_until([&] { return miss->done || env.cycle() >= filled + kHoldCopies; }, kHoldCopies + 1,
                  "the end of the store stream");
    const bool early = miss->done;
    const bool other_early = other->done;
    streams.stop_stores();
    env.run_until([&] { return miss->done || env.cycle() >= filled + kHoldCopies + kDrain; }, kDrain + 2000,
                  "the store data buffer to drain");
    const bool before_release = miss->done;
    streams.stop_loads();
    const uint64_t released = env.cycle();
    release_writebacks(env);
    env.run_until([&] { return miss->done && second->done && other->done; }, kHang,
                  "the misses after the writebacks were answered");
    env.wait(store7, kHang);
    OpP commit = env.do_tx(0, OP_TXEND);
    env.wait_idle(20000);
    const uint64_t other_took = fill_to_answer(watch, other, other_from);

    const std::string names = victims(log, set, from);
    const std::vector<const WritebackLog::Entry*> sent6 = log.of(line_of(l6), from);
    const std::vector<const WritebackLog::Entry*> sent7 = log.of(line_of(l7), from);
    printf("install_held_ways: copies: fill to answer %s, answered %s after the writebacks were released "
           "(%s before); L6 first left as op %d, L7 as op %d; victims %s\n",
           cycles(fill_to_answer(watch, miss, asked)).c_str(),
           miss->done && miss->done_cycle >= released ? cycles(miss->done_cycle - released).c_str() : "not",
           early ? "answered during the stores" : before_release ? "answered after the stores" : "not answered",
           sent6.empty() ? -1 : sent6.front()->op, sent7.empty() ? -1 : sent7.front()->op, names.c_str());
    printf("install_held_ways: copies: a miss into another set with invalid ways, asked %llu cycles after the held "
           "set's fill and behind a second miss into it, answered %s after its fill%s\n",
           (unsigned long long)(other_from - filled), cycles(other_took).c_str(),
           other_early ? "" : ", after the writebacks were released");
    check_load(env, second, "the second load into the held set");
    check_load(env, other, "the load into another set");
    EXPECT(env, !before_release,
           "the install was done in cycle %llu while every way was held by a copy or a store data buffer entry, or "
           "was dirty with every writeback entry taken",
           (unsigned long long)miss->done_cycle);
    check_load(env, miss, "the load waiting on the fill beside the copies");
    EXPECT(env, !sent6.empty() && sent6.front()->op == REQ_WB_KEEP_EXCL,
           "L6 did not leave first as its copy (first op %d)", sent6.empty() ? -1 : sent6.front()->op);
    EXPECT(env, !sent7.empty() && sent7.front()->op == REQ_WB_KEEP_EXCL,
           "L7 did not leave first as its copy (first op %d)", sent7.empty() ? -1 : sent7.front()->op);
    EXPECT(env, commit->tx_rsp.status == TX_OK, "thread 0's transaction with the store to L7 ended with %d cause %s",
           commit->tx_rsp.status, cause_name(commit->tx_rsp.cause));
    for (int k = 0; k < 2; ++k) {
      const std::vector<const WritebackLog::Entry*>& sent = k == 0 ? sent6 : sent7;
      if (sent.empty() || sent.front()->op != REQ_WB_KEEP_EXCL) continue;
      EXPECT(env, sent.front()->written != 0, "the copy of L%d sent no data", 6 + k);
      for (int word = 0; word < kLineWords; ++word)
        EXPECT(env, sent.front()->data.word[word] == image[k][word],
               "the copy of L%d carried 0x%llx in word %d, 0x%llx committed before it", 6 + k,
               (unsigned long long)sent.front()->data.word[word], word, (unsigned long long)image[k][word]);
    }
    check_set(env, set, "copies");
    streams.words[1].clear();
    EXPECT(env, other_early,
           "a fill into another set with invalid ways was installed only after the writebacks were answered, %s after "
           "its fill, while two installs waited in the held set",
           cycles(other_took).c_str());
  }
}
