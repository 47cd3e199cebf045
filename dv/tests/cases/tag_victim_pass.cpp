// =============================================================================
// tag_victim_pass.cpp : victim choice over a failing snoop tag copy
// =============================================================================
#include <cstdio>
#include <string>
#include <vector>

#include "copy_steps.h"
#include "inject.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase           = 0x82600000ull;
constexpr uint64_t kHot            = kBase + 0x1f80 + 3 * 8;  // bank 3, set 126
constexpr uint64_t kStoredWord     = 3 * 8;                   // bank 3 in the even sets
constexpr int      kSnoopCopy      = 1 << 3;
constexpr int      kTagParity      = 31;
constexpr int      kTagBit         = 4;
constexpr uint64_t kAliasBit       = uint64_t(1) << (13 + kTagBit);  // tag from address bit 13
constexpr int      kLatency        = 20;
constexpr int      kBurst          = kWays;
constexpr uint32_t kSetWaySyndrome = 0x7fff7000;  // ERR_STATUS SET, SYNDROME and WAY

// REQ in T+5, the home node latency, two RDAT beats, the victim request and
// its answer, the bank writes within 16 cycles, the state update and the
// three pipe advances of the reissued load
constexpr uint64_t kLoneMiss       = 5 + kLatency + 2 + 3 + 16 + 1 + 3;

// The specification gives no bound on an install's wait for a victim. Four
// lone misses leave ample room for one refused request and the repair.
constexpr uint64_t kBound          = 4 * kLoneMiss;

// Only turns a hang into a failure
constexpr uint64_t kHang           = 10000;

// After its repair X is the one way free of store data, so the install must
// be given a way while the stream still runs
constexpr uint64_t kStreamBound    = 2000;

uint64_t set_base(int set) { return kBase + kLineBytes * uint64_t(set); }
uint64_t way_line(int set, int way) { return set_base(set) + kWayStride * uint64_t(way); }
uint32_t err_class(uint32_t status) { return (status >> 4) & 15; }
uint32_t err_unit(uint32_t status) { return (status >> 8) & 7; }
const char* flip_name(int position) { return position == kTagParity ? "parity bit" : "tag bit"; }

// =============================================================================
// Error counts around one upset
// =============================================================================
struct TagCounts {
  uint32_t parity = 0;
  uint32_t fatal = 0;

  void start(Env& env) {
    env.apb_write(reg::kErrStatus, 1);
    parity = read(env, reg::cnt_err(reg::kTagParity));
    fatal = read(env, reg::cnt_err(reg::kTagFatal));
  }

  // One repair of X, logged as its TAG_PARITY
  void check(Env& env, const std::string& label, uint64_t x) {
    const uint32_t parity_now = read(env, reg::cnt_err(reg::kTagParity));
    const uint32_t fatal_now = read(env, reg::cnt_err(reg::kTagFatal));
    const uint32_t status = read(env, reg::kErrStatus);
    const uint32_t overflow = read(env, reg::kErrOverflow);
    const uint64_t logged = err_addr(env);
    printf("%s: TAG_PARITY +%u, TAG_FATAL +%u, ERR_STATUS 0x%08x at 0x%llx, ERR_OVERFLOW %u\n", label.c_str(),
           parity_now - parity, fatal_now - fatal, status, (unsigned long long)logged, overflow);
    EXPECT(env, fatal_now == fatal, "%s: CNT_ERR_TAG_FATAL rose by %u with one failing tag copy", label.c_str(),
           fatal_now - fatal);
    EXPECT(env, parity_now == parity + 1, "%s: CNT_ERR_TAG_PARITY rose by %u, 1 expected", label.c_str(),
           parity_now - parity);
    EXPECT(env, (status & 1) && !(status & 2) && (status & 4) && err_class(status) == uint32_t(reg::kTagParity) &&
                    err_unit(status) == 1 && (status & kSetWaySyndrome) == 0 && logged == x && overflow == 0,
           "%s: ERR_STATUS 0x%08x ERR_ADDR 0x%llx ERR_OVERFLOW %u, one TAG_PARITY in unit TAG at 0x%llx with SET, "
           "WAY and SYNDROME zero expected",
           label.c_str(), status, (unsigned long long)logged, overflow, (unsigned long long)x);
  }
};

// =============================================================================
// Shared checks
// =============================================================================
int requests_naming(const PortWatch& watch, uint64_t line, uint64_t from) {
  int n = 0;
  for (int op = REQ_RD_SHARED; op <= REQ_WB_KEEP_SHARED; ++op) n += watch.count(op, line, from);
  return n;
}

// A tag-bit upset believed by the victim answer would send X out under the
// line that differs in that bit
void check_alias(Env& env, const PortWatch& watch, const std::string& label, uint64_t x, int position,
                 uint64_t from) {
  if (position == kTagParity) return;
  const uint64_t alias = x ^ kAliasBit;
  const int n = requests_naming(watch, line_of(alias), from);
  EXPECT(env, n == 0, "%s: %d requests named 0x%llx, the line X (0x%llx) becomes with its upset tag bit",
         label.c_str(), n, (unsigned long long)alias, (unsigned long long)x);
}

// Every writeback of X is a WB_FULL with the serial image
void check_left(Env& env, const WritebackLog& log, const std::string& label, uint64_t x, uint64_t from,
                size_t most) {
  const auto left = log.of(line_of(x), from);
  EXPECT(env, left.size() <= most, "%s: X (0x%llx) left with %zu writebacks, at most %zu expected", label.c_str(),
         (unsigned long long)x, left.size(), most);
  for (const WritebackLog::Entry* e : left) {
    EXPECT(env, e->op == REQ_WB_FULL && e->data.poison == 0,
           "%s: X left as %s with poison mask 0x%02x, an unpoisoned WB_FULL expected", label.c_str(),
           req_name(e->op), e->data.poison);
    for (int w = 0; w < kLineWords; ++w) {
      const uint64_t want = env.serial.committed(x + 8 * uint64_t(w));
      EXPECT(env, e->data.word[w] == want, "%s: word %d of X left as 0x%016llx, 0x%016llx expected", label.c_str(),
             w, (unsigned long long)e->data.word[w], (unsigned long long)want);
    }
  }
}

void check_load(Env& env, const OpP& load, const std::string& label, const char* what) {
  const uint64_t want = env.serial.committed(word_addr(load->ld.addr));
  EXPECT(env, load->done && load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
         "%s: %s of 0x%llx returned %s 0x%016llx, 0x%016llx expected", label.c_str(), what,
         (unsigned long long)load->ld.addr, load->done ? status_name(load->ld_rsp.status) : "nothing",
         (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
}

// The lines are snooped out, then memory must hold the serial image
void check_memory(Env& env, const std::vector<uint64_t>& lines, const std::string& label) {
  if (Log::get().stopped()) return;
  for (uint64_t line : lines) env.home.send_snoop_to_l1(SNP_INV, line_of(line), env.cycle());
  env.wait_idle(kHang);
  for (uint64_t line : lines) {
    const LineData& held = env.home.memory(line_of(line));
    for (int w = 0; w < kLineWords; ++w) {
      const uint64_t want = env.serial.committed(line + 8 * uint64_t(w));
      EXPECT(env, held.word[w] == want && !((held.poison >> w) & 1),
             "%s: memory word %d of 0x%llx holds 0x%016llx (poison mask 0x%02x), 0x%016llx expected", label.c_str(),
             w, (unsigned long long)line, (unsigned long long)held.word[w], held.poison,
             (unsigned long long)want);
    }
  }
}

std::vector<uint64_t> set_lines(int set, int count) {
  std::vector<uint64_t> lines;
  for (int way = 0; way < count; ++way) lines.push_back(way_line(set, way));
  return lines;
}

// Dirty lines of the set written back since `from`
std::string victims(const WritebackLog& log, int set, int count, uint64_t from) {
  std::string names;
  for (int way = 0; way < count; ++way)
    for (const WritebackLog::Entry* e : log.of(line_of(way_line(set, way)), from))
      names += (names.empty() ? "L" : ", L") + std::to_string(way) + " in cycle " + std::to_string(e->sent);
  return names.empty() ? std::string("none") : names;
}

// =============================================================================
// Upset in the snoop copy
// =============================================================================
// The install of X is the next tag write, so the flip lands in its
// snoop-copy entry alone. Returns the cycle in which the fill load is issued.
uint64_t plant_x(Env& env, uint64_t x, int position, bool dirty, uint64_t value) {
  if (!arm(env, reg::kInjTag, 1, position, position, kSnoopCopy)) return 0;
  const uint64_t flipped = env.cycle();
  OpP fill = env.do_load(0, x + kStoredWord);
  if (!injected(env)) return 0;
  EXPECT(env, fill->ld_rsp.status == LD_OK, "the fill load of X returned %s", status_name(fill->ld_rsp.status));
  if (dirty) {
    env.do_store(0, x + kStoredWord, value);
    env.do_tx(0, OP_TXSTAT);
  }
  return flipped;
}

// Loads of the seven other lines leave X the oldest way
void age_x(Env& env, int set) {
  for (int way = 0; way < kWays - 1; ++way) env.do_load(0, way_line(set, way) + kStoredWord);
  env.wait_idle();
}

// =============================================================================
// One install beside X
// =============================================================================
// Seven lines fill the set, clean or dirty as X, and X takes the upset. Once
// X is the oldest way a new line of the set misses. The victim read must
// leave X out, so the install takes one of the seven within the bound and X
// stays in the cache: it is not written back and a load of it hits with its
// stored data. With dirty lines the victim shows as one WB_FULL of another
// line.
void install_beside(Env& env, PortWatch& watch, WritebackLog& log, const char* name, bool dirty) {
  Injector inj(env);
  if (!inj.probe()) return;
  const int positions[] = {kTagParity, kTagBit};
  for (int round = 0; round < 2 && !Log::get().stopped(); ++round) {
    const int set = 2 * round + (dirty ? 8 : 0);
    const uint64_t x = way_line(set, kWays - 1);
    const uint64_t value = 0x5e00000000000000ull | uint64_t(set) << 8 | 0x5a;
    const std::string label = std::string(name) + " round " + std::to_string(round) + " (" +
                              flip_name(positions[round]) + ")";

    // Seven valid lines
    for (int way = 0; way < kWays - 1; ++way) {
      if (dirty)
        env.do_store(1, way_line(set, way) + kStoredWord, 0x1100000000000000ull | uint64_t(set) << 8 | uint64_t(way));
      else
        env.do_load(0, way_line(set, way) + kStoredWord);
    }
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    TagCounts counts;
    counts.start(env);

    // X with its upset, then the oldest way
    const uint64_t flipped = plant_x(env, x, positions[round], dirty, value);
    if (Log::get().stopped()) return;
    age_x(env, set);

    // New line of the set
    const uint64_t asked = env.cycle();
    OpP miss = env.core.load(1, way_line(set, kWays) + kStoredWord);
    env.run_until([&] { return miss->done; }, kHang, "the miss beside X");
    const uint64_t took = miss->done ? miss->done_cycle - miss->first_accept : kHang;
    env.wait_idle();
    const std::string names = victims(log, set, kWays - 1, asked);
    printf("%s: miss answered %llu cycles after acceptance (bound %llu), %zu writebacks of X, victims %s\n",
           label.c_str(), (unsigned long long)took, (unsigned long long)kBound, log.of(line_of(x), flipped).size(),
           names.c_str());
    EXPECT(env, took <= kBound, "%s: the miss beside X was answered %llu cycles after acceptance, bound %llu",
           label.c_str(), (unsigned long long)took, (unsigned long long)kBound);
    check_load(env, miss, label, "the miss beside X");
    EXPECT(env, log.of(line_of(x), flipped).empty(), "%s: X (0x%llx) was written back at the install",
           label.c_str(), (unsigned long long)x);
    if (dirty) {
      int others = 0;
      for (int way = 0; way < kWays - 1; ++way) others += int(log.of(line_of(way_line(set, way)), asked).size());
      EXPECT(env, others == 1, "%s: %d writebacks of the seven other dirty lines, the one victim expected",
             label.c_str(), others);
    }
    check_alias(env, watch, label, x, positions[round], flipped);

    // X still held with its data
    OpP again = env.do_load(0, x + kStoredWord);
    check_load(env, again, label, "the load of X after the install");
    if (dirty)
      EXPECT(env, again->ld_rsp.data == value, "%s: X returned 0x%016llx, 0x%016llx stored", label.c_str(),
             (unsigned long long)again->ld_rsp.data, (unsigned long long)value);
    const int fetched = watch.reads(line_of(x), asked);
    EXPECT(env, fetched == 0, "%s: X was fetched again %d times after the install, so the install took its way",
           label.c_str(), fetched);
    counts.check(env, label, x);
    check_memory(env, set_lines(set, kWays + 1), label);
  }
}

// =============================================================================
// Stream of stores to the seven other lines
// =============================================================================
// Thread 0 reads the hot word on both load ports whenever they are free, so
// bank 3 of the even sets is left to the store data buffer only when it takes
// the bank. Each thread stores a new value to word 3 of its lines in turn
// whenever the store port is free.
struct Streams {
  Env& env;
  bool loads = false;
  bool stores = false;
  std::vector<uint64_t> words[2];
  size_t next[2] = {0, 0};
  uint64_t stored = 0;
  uint64_t tag = 0;
  uint8_t mask = 0xff;

  explicit Streams(Env& e) : env(e) {
    env.core.stream = [this](int t, bool store) -> OpP {
      if (!store) return loads && t == 0 ? env.core.load(0, kHot) : nullptr;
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

}  // namespace

// =============================================================================
// Tests
// =============================================================================
// Dirty X and seven dirty lines. Round 0 flips the parity bit of X's snoop
// copy entry and round 1 a tag bit, each in its own set.
STV_TEST(tag_victim_pass_dirty) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  install_beside(env, watch, log, "tag_victim_pass_dirty", true);
}

// Clean X and seven clean lines. X must not be dropped, so its next load
// hits without a request.
STV_TEST(tag_victim_pass_clean) {
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  install_beside(env, watch, log, "tag_victim_pass_clean", false);
}

// X takes the upset, clean in rounds 0 and 2 and dirty in rounds 1 and 3.
// In rounds 0 and 1 thread 0 then reads X and the seven other lines in one
// transaction, X first, so every way has R only and X is the oldest. In
// rounds 2 and 3 it reads only the seven, so X is the one way without R or W.
// Thread 1 misses into the set outside a transaction. The install must take
// one of the seven, whose R moves to the signature, and thread 0 must neither
// abort nor lose X: its TXSTAT answers at depth 1, a load of X hits with its
// data, X is not written back and TXEND commits. A last round repeats round 3
// without the upset and prints whether the install then took X, to show
// which way the choice would otherwise make.
STV_TEST(tag_victim_pass_read_set) {
  const char* name = "tag_victim_pass_read_set";
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  Injector inj(env);
  if (!inj.probe()) return;
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  const int positions[] = {kTagParity, kTagBit};
  for (int round = 0; round < 4 && !Log::get().stopped(); ++round) {
    const bool dirty = round % 2 == 1;
    const bool x_read = round < 2;
    const int position = positions[round % 2];
    const int set = 20 + 2 * round;
    const uint64_t x = way_line(set, kWays - 1);
    const uint64_t value = 0x6e00000000000000ull | uint64_t(set) << 8 | 0x5a;
    const std::string label = std::string(name) + " round " + std::to_string(round) + " (" +
                              (dirty ? "dirty" : "clean") + " X " + (x_read ? "in" : "outside") +
                              " the read set, " + flip_name(position) + ")";

    // Seven clean lines, then X with its upset
    for (int way = 0; way < kWays - 1; ++way) env.do_load(0, way_line(set, way) + kStoredWord);
    env.wait_idle();
    TagCounts counts;
    counts.start(env);
    const uint64_t flipped = plant_x(env, x, position, dirty, value);
    if (Log::get().stopped()) return;
    env.wait_idle();
    const uint64_t aborts0 = env.ref.stats().aborts[0];

    // Thread 0's read set
    const uint64_t begun = env.cycle();
    env.do_tx(0, OP_TXBEGIN);
    if (x_read) {
      OpP first = env.do_load(0, x + kStoredWord);
      check_load(env, first, label, "the tracked load of X");
    }
    for (int way = 0; way < kWays - 1; ++way) env.do_load(0, way_line(set, way) + kStoredWord);

    // Thread 1 misses into the set
    OpP miss = env.core.load(1, way_line(set, kWays) + kStoredWord);
    env.run_until([&] { return miss->done; }, kHang, "the miss beside X");
    const uint64_t took = miss->done ? miss->done_cycle - miss->first_accept : kHang;
    env.run(20);
    EXPECT(env, took <= kBound, "%s: the miss beside X was answered %llu cycles after acceptance, bound %llu",
           label.c_str(), (unsigned long long)took, (unsigned long long)kBound);
    check_load(env, miss, label, "the miss beside X");

    // Thread 0 still in its transaction, X still held
    OpP stat = env.do_tx(0, OP_TXSTAT);
    EXPECT(env, stat->tx_rsp.status == TX_OK && stat->tx_rsp.depth == 1 && !env.ref.thread(0).doomed,
           "%s: thread 0's TXSTAT after the install answered status %d depth %d (doomed %d)", label.c_str(),
           stat->tx_rsp.status, stat->tx_rsp.depth, int(env.ref.thread(0).doomed));
    OpP again = env.do_load(0, x + kStoredWord);
    check_load(env, again, label, "the load of X after the install");
    if (dirty)
      EXPECT(env, again->ld_rsp.data == value, "%s: X returned 0x%016llx, 0x%016llx stored", label.c_str(),
             (unsigned long long)again->ld_rsp.data, (unsigned long long)value);
    const int fetched = watch.reads(line_of(x), begun);
    EXPECT(env, fetched == 0, "%s: X was fetched again %d times after the install, so the install took its way",
           label.c_str(), fetched);
    OpP end = env.do_tx(0, OP_TXEND);
    env.wait_idle();
    const uint64_t aborts = env.ref.stats().aborts[0] - aborts0;
    printf("%s: miss answered %llu cycles after acceptance (bound %llu), TXSTAT depth %d, TXEND status %d cause %s, "
           "%llu aborts of thread 0, %zu writebacks of X\n",
           label.c_str(), (unsigned long long)took, (unsigned long long)kBound, stat->tx_rsp.depth,
           end->tx_rsp.status, cause_name(end->tx_rsp.cause), (unsigned long long)aborts,
           log.of(line_of(x), flipped).size());
    EXPECT(env, end->tx_rsp.status == TX_OK && aborts == 0,
           "%s: thread 0's transaction ended with status %d cause %s after %llu aborts", label.c_str(),
           end->tx_rsp.status, cause_name(end->tx_rsp.cause), (unsigned long long)aborts);
    EXPECT(env, log.of(line_of(x), flipped).empty(), "%s: X (0x%llx) was written back", label.c_str(),
           (unsigned long long)x);
    check_alias(env, watch, label, x, position, flipped);
    counts.check(env, label, x);
    check_memory(env, set_lines(set, kWays + 1), label);
  }
  if (Log::get().stopped()) return;

  // Control without the upset
  const int set = 28;
  const uint64_t x = way_line(set, kWays - 1);
  const std::string label = std::string(name) + " control";
  for (int way = 0; way < kWays - 1; ++way) env.do_load(0, way_line(set, way) + kStoredWord);
  env.do_load(0, x + kStoredWord);
  env.do_store(0, x + kStoredWord, 0x6f00000000000000ull | 0x5a);
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
  const uint64_t begun = env.cycle();
  env.do_tx(0, OP_TXBEGIN);
  for (int way = 0; way < kWays - 1; ++way) env.do_load(0, way_line(set, way) + kStoredWord);
  OpP miss = env.core.load(1, way_line(set, kWays) + kStoredWord);
  env.run_until([&] { return miss->done; }, kHang, "the miss of the control round");
  check_load(env, miss, label, "the miss of the control round");
  OpP end = env.do_tx(0, OP_TXEND);
  env.wait_idle();
  EXPECT(env, end->tx_rsp.status == TX_OK, "%s: thread 0's transaction ended with status %d cause %s",
         label.c_str(), end->tx_rsp.status, cause_name(end->tx_rsp.cause));
  printf("%s: without the upset the install %s dirty X outside the read set\n", label.c_str(),
         log.of(line_of(x), begun).empty() ? "left alone" : "took");
  check_memory(env, set_lines(set, kWays + 1), label);
}

// Seven dirty lines and dirty X, which takes the upset and is then the oldest
// way. While thread 0 keeps bank 3 busy with loads, both threads store to
// word 3 of the seven other lines in turn, full words in round 0 and half
// words in round 1, so their ways keep store data waiting in the buffer. A
// miss into the set then finds X failing and, whenever the stream holds the
// seven, no way left, so it must ask again and then find X repaired. The
// install must be done while the stream runs, within 2,000 cycles of the
// fill. X may leave only after its repair, once, as a WB_FULL with its data
// under its own line address. A round in which X does not leave met a free
// way among the seven, and the test fails when X leaves in no round.
STV_TEST(tag_victim_pass_held_ways) {
  const char* name = "tag_victim_pass_held_ways";
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  Injector inj(env);
  if (!inj.probe()) return;
  Streams streams(env);
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  env.do_load(0, kHot);
  env.wait_idle();

  const int positions[] = {kTagParity, kTagBit};
  const uint8_t masks[] = {0xff, 0x0f};
  int x_left = 0;
  for (int round = 0; round < 4 && !Log::get().stopped(); ++round) {
    const int set = 30 + 2 * round;
    const int position = positions[round % 2];
    const uint64_t x = way_line(set, kWays - 1);
    const uint64_t value = 0x7e00000000000000ull | uint64_t(set) << 8 | 0x5a;
    const std::string label = std::string(name) + " round " + std::to_string(round) + " (" +
                              (masks[round / 2] == 0xff ? "full" : "half") + " words, " + flip_name(position) + ")";

    // Seven dirty lines, then dirty X with its upset as the oldest way
    for (int way = 0; way < kWays - 1; ++way)
      env.do_store(1, way_line(set, way) + kStoredWord, 0x1100000000000000ull | uint64_t(set) << 8 | uint64_t(way));
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    TagCounts counts;
    counts.start(env);
    const uint64_t flipped = plant_x(env, x, position, true, value);
    if (Log::get().stopped()) return;
    age_x(env, set);

    // Stores to the seven while the loads hold bank 3
    for (int way = 0; way < kWays - 1; ++way) streams.words[way % 2].push_back(way_line(set, way) + kStoredWord);
    streams.tag = uint64_t(set) << 40;
    streams.mask = masks[round / 2];
    streams.loads = true;
    env.run(20);
    streams.stores = true;
    env.run(40);
    const uint64_t asked = env.cycle();
    const uint64_t stored0 = env.core.stores_accepted;
    OpP miss = env.core.load(1, way_line(set, kWays) + kStoredWord);
    const uint64_t n = line_of(way_line(set, kWays));
    env.run_until([&] { return watch.granted(n, asked) != 0; }, kHang, "the fill of the miss");
    const uint64_t filled = watch.granted(n, asked);
    env.run_until([&] { return miss->done || env.cycle() >= filled + kStreamBound; }, kStreamBound + 1,
                  "the install under the store stream");
    const bool during = miss->done;
    const uint64_t accepted = env.core.stores_accepted - stored0;
    streams.stop_stores();
    env.run_until([&] { return miss->done; }, kHang, "the install after the store stream stopped");
    streams.stop_loads();
    env.wait_idle();
    streams.words[0].clear();
    streams.words[1].clear();

    const size_t left = log.of(line_of(x), flipped).size();
    x_left += left > 0;
    printf("%s: fill to answer %llu cycles, %s; %llu stores accepted; victims %s%s\n", label.c_str(),
           (unsigned long long)(miss->done && filled ? miss->done_cycle - filled : 0),
           during ? "during the stream" : "after the stream stopped", (unsigned long long)accepted,
           victims(log, set, kWays, asked).c_str(), left ? ", X among them" : "");
    EXPECT(env, during,
           "%s: the install was not given a way within %llu cycles of its fill while the stream held only the seven "
           "other ways",
           label.c_str(), (unsigned long long)kStreamBound);
    check_load(env, miss, label, "the miss beside X");
    check_left(env, log, label, x, flipped, 1);
    check_alias(env, watch, label, x, position, flipped);
    counts.check(env, label, x);

    // X read back, then every line snooped out
    OpP again = env.do_load(0, x + kStoredWord);
    check_load(env, again, label, "the load of X after the install");
    EXPECT(env, again->ld_rsp.data == value, "%s: X returned 0x%016llx, 0x%016llx stored", label.c_str(),
           (unsigned long long)again->ld_rsp.data, (unsigned long long)value);
    check_memory(env, set_lines(set, kWays + 1), label);
  }
  printf("%s: X left in %d of 4 rounds\n", name, x_left);
  EXPECT(env, x_left > 0, "%s: X never left, so no round showed an install that met every other way held", name);
}

// Dirty X takes the upset, among four dirty and three clean lines. Eight
// misses into the set follow at once, loads and stores of both threads in
// turn: in round 0 straight after X's store, in round 1 once X is the oldest
// way. Every miss must be answered, no access may hang, and every load and
// line is checked against the reference model and the serial image. X may be
// evicted once it is repaired, as one WB_FULL with its data, and a load of it
// at the end must return its data.
STV_TEST(tag_victim_pass_burst) {
  const char* name = "tag_victim_pass_burst";
  bring_up(env);
  PortWatch watch(env);
  WritebackLog log(env, watch);
  Injector inj(env);
  if (!inj.probe()) return;
  env.home.config().latency_min = kLatency;
  env.home.config().latency_max = kLatency;
  const int positions[] = {kTagParity, kTagBit};
  for (int round = 0; round < 2 && !Log::get().stopped(); ++round) {
    const int set = 50 + 2 * round;
    const uint64_t x = way_line(set, kWays - 1);
    const uint64_t value = 0x8e00000000000000ull | uint64_t(set) << 8 | 0x5a;
    const std::string label = std::string(name) + " round " + std::to_string(round) + " (" +
                              flip_name(positions[round]) + ")";

    // Seven lines, the even ways dirty
    for (int way = 0; way < kWays - 1; ++way) {
      if (way % 2 == 0)
        env.do_store(1, way_line(set, way) + kStoredWord, 0x1100000000000000ull | uint64_t(set) << 8 | uint64_t(way));
      else
        env.do_load(1, way_line(set, way) + kStoredWord);
    }
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    TagCounts counts;
    counts.start(env);
    const uint64_t flipped = plant_x(env, x, positions[round], true, value);
    if (Log::get().stopped()) return;
    if (round == 1) age_x(env, set);

    // Eight misses in a row
    std::vector<OpP> ops;
    for (int k = 0; k < kBurst; ++k) {
      const int thread = k % 2;
      const uint64_t word = way_line(set, kWays + k) + kStoredWord;
      if (k % 4 == 1)
        ops.push_back(env.core.store(thread, word, 0x9900000000000000ull | uint64_t(set) << 8 | uint64_t(k)));
      else
        ops.push_back(env.core.load(thread, word));
    }
    const uint64_t asked = env.cycle();
    env.run_until([&] { return all_done(ops); }, kHang, "the burst of misses");
    env.do_tx(0, OP_TXSTAT);
    env.do_tx(1, OP_TXSTAT);
    env.run_until([&] { return env.home.idle() && env.core.idle(); }, kHang, "the burst to drain");
    int loads = 0;
    for (const OpP& op : ops)
      if (op->kind == Op::LOAD) {
        check_load(env, op, label, "a load of the burst");
        ++loads;
      }
    const size_t left = log.of(line_of(x), flipped).size();
    printf("%s: %d misses (%d loads) done %llu cycles after the first was presented, X left %zu times, victims %s\n",
           label.c_str(), kBurst, loads, (unsigned long long)(env.cycle() - asked), left,
           victims(log, set, kWays, asked).c_str());
    check_left(env, log, label, x, flipped, 1);
    check_alias(env, watch, label, x, positions[round], flipped);
    counts.check(env, label, x);

    // X read back, then every line snooped out
    OpP again = env.do_load(0, x + kStoredWord);
    check_load(env, again, label, "the load of X after the burst");
    EXPECT(env, again->ld_rsp.data == value, "%s: X returned 0x%016llx, 0x%016llx stored", label.c_str(),
           (unsigned long long)again->ld_rsp.data, (unsigned long long)value);
    check_memory(env, set_lines(set, kWays + kBurst), label);
  }
}
