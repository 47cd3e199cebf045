// =============================================================================
// meet_c.cpp : commit, store order, timer and scrubber meetings
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "copy_steps.h"
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kArea = 0x80700000ull;

// =============================================================================
// Observers
// =============================================================================
struct Notes {
  explicit Notes(Env& env) : env_(env), previous_(env.core.on_abort) {
    env.core.on_abort = [this](uint64_t c, const AbortNote& n) {
      if (previous_) previous_(c, n);
      list.push_back({c, n});
    };
  }
  ~Notes() { env_.core.on_abort = previous_; }

  int count(int thread, uint64_t from) const {
    int n = 0;
    for (const auto& e : list) n += e.second.thread == thread && e.first >= from;
    return n;
  }
  uint64_t first(int thread, uint64_t from) const {
    for (const auto& e : list)
      if (e.second.thread == thread && e.first >= from) return e.first;
    return 0;
  }

  std::vector<std::pair<uint64_t, AbortNote>> list;

 private:
  Env& env_;
  std::function<void(uint64_t, const AbortNote&)> previous_;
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
  env.in_.psel = env.in_.penable = false;
  return access;
}

const char* tx_status(int status) { return status == TX_OK ? "OK" : "ABORTED"; }

void print_sweep(const char* name, const std::map<int, std::string>& seen) {
  printf("%s:", name);
  for (const auto& s : seen) printf(" %d:%s", s.first, s.second.c_str());
  printf("\n");
}

}  // namespace

// =============================================================================
// Sibling access and commit
// =============================================================================
// Thread 0 has written words 0 and 1 of line A. Thread 1 loads or stores
// word 0 a swept number of cycles before or after thread 0's TXEND is
// presented, outside a transaction in the first two passes and inside one
// in the last two. Either the conflict aborts thread 0 or the commit comes
// first, and the sibling must never see a mix of the two images.
STV_TEST(meet_c_sibling_commit) {
  bring_up(env);
  Notes notes(env);
  std::map<int, std::string> seen[4];
  int outcomes[4][2] = {{0, 0}, {0, 0}, {0, 0}, {0, 0}};
  const char* kPass[] = {"load", "store", "tracked load", "tracked store"};

  for (int pass = 0; pass < 4 && !Log::get().stopped(); ++pass) {
    const bool store = pass % 2 == 1;
    const bool tracked = pass >= 2;
    for (int offset = -10; offset <= 8 && !Log::get().stopped(); ++offset) {
      const uint64_t a = kArea + 0x1000 * uint64_t(pass) + 0x40 * uint64_t(offset + 10);
      const uint64_t old0 = 0x1000 + uint64_t(offset + 10);
      const uint64_t old1 = 0x2000 + uint64_t(offset + 10);
      const uint64_t new0 = 0x3000 + uint64_t(offset + 10);
      const uint64_t new1 = 0x4000 + uint64_t(offset + 10);
      const uint64_t sibling = 0x5000 + uint64_t(offset + 10);

      // Line A exclusive and dirty, then written by thread 0
      env.do_store(0, a, old0);
      env.do_store(0, a + 8, old1);
      env.wait_idle();
      env.do_tx(0, OP_TXBEGIN);
      env.do_store(0, a, new0);
      env.do_store(0, a + 8, new1);
      env.run(20);

      // Sibling access around the TXEND
      if (tracked) env.do_tx(1, OP_TXBEGIN);
      const uint64_t start = env.cycle();
      OpP end, access;
      auto sibling_access = [&] {
        access = store ? env.core.store(1, a, sibling) : env.core.load(1, a, SIZE_8);
      };
      if (offset < 0) {
        sibling_access();
        env.run(uint64_t(-offset));
        end = env.core.txop(0, OP_TXEND);
      } else {
        end = env.core.txop(0, OP_TXEND);
        env.run(uint64_t(offset));
        sibling_access();
      }
      env.wait(end);
      env.wait(access);
      OpP sibling_end = env.do_tx(1, tracked ? OP_TXEND : OP_TXSTAT);
      env.wait_idle();
      EXPECT(env, sibling_end->tx_rsp.status == TX_OK, "%s at offset %d: thread 1's %s returned %s cause %s",
             kPass[pass], offset, op_name(sibling_end->st.op), tx_status(sibling_end->tx_rsp.status),
             cause_name(sibling_end->tx_rsp.cause));

      // One image or the other
      const bool committed = end->tx_rsp.status == TX_OK;
      outcomes[pass][committed]++;
      seen[pass][offset] = committed ? "C" : "A";
      if (!committed)
        EXPECT(env, end->tx_rsp.cause == CAUSE_CONFLICT_SIB && notes.count(0, start) == 1,
               "%s at offset %d: TXEND returned ABORTED with %s and %d notes, CONFLICT_SIB and 1 note expected",
               kPass[pass], offset, cause_name(end->tx_rsp.cause), notes.count(0, start));
      else
        EXPECT(env, notes.count(0, start) == 0, "%s at offset %d: TXEND returned OK after an abort note",
               kPass[pass], offset);
      if (!store) {
        const uint64_t want = committed ? new0 : old0;
        EXPECT(env, access->ld_rsp.status == LD_OK && access->ld_rsp.data == want,
               "%s at offset %d: %s 0x%llx with TXEND %s, 0x%llx expected", kPass[pass], offset,
               status_name(access->ld_rsp.status), (unsigned long long)access->ld_rsp.data,
               tx_status(end->tx_rsp.status), (unsigned long long)want);
      }
      OpP word0 = env.do_load(0, a);
      OpP word1 = env.do_load(0, a + 8);
      const uint64_t want0 = store ? sibling : committed ? new0 : old0;
      const uint64_t want1 = committed ? new1 : old1;
      EXPECT(env, word0->ld_rsp.data == want0 && word1->ld_rsp.data == want1,
             "%s at offset %d: words 0x%llx 0x%llx after TXEND %s, 0x%llx 0x%llx expected",
             kPass[pass], offset, (unsigned long long)word0->ld_rsp.data,
             (unsigned long long)word1->ld_rsp.data, tx_status(end->tx_rsp.status), (unsigned long long)want0,
             (unsigned long long)want1);
    }
  }

  for (int pass = 0; pass < 4; ++pass) {
    const std::string title =
        std::string("meet_c_sibling_commit: ") + kPass[pass] + " offset to TXEND (A aborted, C committed)";
    print_sweep(title.c_str(), seen[pass]);
  }
  for (int pass = 0; pass < 4; ++pass)
    EXPECT(env, outcomes[pass][0] > 0 && outcomes[pass][1] > 0, "the %s sweep never crossed the commit",
           kPass[pass]);
}

// =============================================================================
// Plain stores of both threads to one word
// =============================================================================
// Both threads store to one word of a line that misses, a swept number of
// cycles apart and in either thread order, so both wait for the one install.
// Whichever store is performed last, every reader afterwards must see the
// same value, the home node's copy included.
STV_TEST(meet_c_plain_stores_one_word) {
  bring_up(env);
  PortWatch watch(env);
  std::string winners;
  int joined = 0;

  for (int round = 0; round < 16 && !Log::get().stopped(); ++round) {
    const int gap = round % 4;
    const int first = (round / 4) % 2;
    const bool partial = round >= 8;
    const uint64_t a = kArea + 0x10000 + 0x40 * uint64_t(round) + 8;
    const uint64_t value[2] = {0xa0a0000000000000ull | uint64_t(round), 0xb0b0000000000000ull | uint64_t(round)};
    const uint8_t mask = partial ? 0x0f : 0xff;

    // Two stores to the word of a missing line
    const uint64_t from = env.cycle();
    OpP one = env.core.store(first, a, value[first], mask);
    if (gap) env.run(uint64_t(gap));
    OpP two = env.core.store(1 - first, a, value[1 - first], mask);
    env.wait(one);
    env.wait(two);
    env.do_tx(0, OP_TXSTAT);
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    joined += watch.reads(line_of(a), from) == 1;

    // Every reader agrees
    OpP read0 = env.do_load(0, a);
    OpP read1 = env.do_load(1, a);
    const uint64_t bytes = partial ? 0xffffffffull : ~0ull;
    const uint64_t seen = read0->ld_rsp.data & bytes;
    const uint64_t low[2] = {value[0] & bytes, value[1] & bytes};
    EXPECT(env, read0->ld_rsp.data == read1->ld_rsp.data,
           "round %d: thread 0 reads 0x%llx and thread 1 reads 0x%llx", round,
           (unsigned long long)read0->ld_rsp.data, (unsigned long long)read1->ld_rsp.data);
    EXPECT(env, seen == low[0] || seen == low[1], "round %d: the word reads 0x%llx, neither store's value", round,
           (unsigned long long)read0->ld_rsp.data);
    winners += seen == low[0] ? '0' : seen == low[1] ? '1' : '-';

    env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
    env.wait_idle();
    const uint64_t memory = env.home.memory(line_of(a)).word[1];
    EXPECT(env, memory == read0->ld_rsp.data, "round %d: memory holds 0x%llx, the L1 showed 0x%llx", round,
           (unsigned long long)memory, (unsigned long long)read0->ld_rsp.data);
  }

  printf("meet_c_plain_stores_one_word: thread whose value stayed per round %s, rounds with one read for both %d\n",
         winners.c_str(), joined);
  EXPECT(env, joined >= 8, "only %d rounds sent a single read for both stores", joined);
}

// =============================================================================
// TX response and abort notification
// =============================================================================
// Thread 0's transaction has written line A, and its last abort was an
// EXPLICIT one with a known code. An SNP_INV of A aborts it while a TXSTAT,
// or a nested TXBEGIN, is presented a swept number of cycles after the snoop.
// A response in or after the cycle of the note must carry the new abort,
// and an earlier one the old record.
STV_TEST(meet_c_tx_response_abort) {
  bring_up(env);
  Notes notes(env);
  std::map<int, int> distances;

  for (int round = 0; round < 32 && !Log::get().stopped(); ++round) {
    const int delay = round % 16;
    const int op = round < 16 ? OP_TXSTAT : OP_TXBEGIN;
    const uint64_t a = kArea + 0x20000 + 0x40 * uint64_t(round);
    const uint8_t code = uint8_t(0x40 + round);

    // Old record: EXPLICIT with this round's code
    env.do_store(0, a, 1);
    env.wait_idle();
    env.do_tx(0, OP_TXBEGIN);
    env.do_tx(0, OP_TXABORT, false, code);

    // Written line, then the snoop and the operation
    env.do_tx(0, OP_TXBEGIN);
    env.do_store(0, a, 0x7700 + uint64_t(round));
    env.run(20);
    const uint64_t start = env.cycle();
    env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle());
    if (delay) env.run(uint64_t(delay));
    OpP probe = env.core.txop(0, op);
    env.wait(probe);
    env.run_until([&] { return notes.count(0, start) > 0; }, 400, "the abort note");
    const uint64_t note = notes.first(0, start);
    const int distance = int(int64_t(probe->done_cycle) - int64_t(note));
    distances[distance]++;

    const TxRsp& rsp = probe->tx_rsp;
    const int depth = op == OP_TXBEGIN ? 2 : 1;
    if (probe->done_cycle >= note)
      EXPECT(env,
             rsp.status == TX_ABORTED && rsp.cause == CAUSE_CONFLICT_EXT && rsp.code == 0 && rsp.conflict_valid &&
                 rsp.conflict_addr == (a & ~uint64_t(kLineBytes - 1)) && rsp.depth == depth,
             "round %d: %s answered %d cycles after the note with %s cause %s code 0x%x depth %d, ABORTED with "
             "CONFLICT_EXT at depth %d expected",
             round, op_name(op), distance, tx_status(rsp.status), cause_name(rsp.cause), rsp.code, rsp.depth,
             depth);
    else
      EXPECT(env, rsp.status == TX_OK && rsp.cause == CAUSE_EXPLICIT && rsp.code == code && rsp.depth == depth,
             "round %d: %s answered %d cycles before the note with %s cause %s code 0x%x depth %d, OK with "
             "EXPLICIT code 0x%x at depth %d expected",
             round, op_name(op), -distance, tx_status(rsp.status), cause_name(rsp.cause), rsp.code, rsp.depth,
             code, depth);
    env.do_tx(0, OP_TXABORT);
    env.wait_idle();
  }

  printf("meet_c_tx_response_abort: response minus note cycle reached:");
  for (const auto& d : distances) printf(" %d(%d)", d.first, d.second);
  printf("\n");
  EXPECT(env, distances.count(-1) && distances.count(0) && distances.count(1),
         "the sweep missed the cycle before, of or after the note");
}

// =============================================================================
// FAB_TIMEOUT written while a timer runs
// =============================================================================
// A read whose first answer is lost is outstanding when FAB_TIMEOUT is
// written 50 cycles after it left. The resend must follow the new value,
// counted from the cycle the read left, or the second cycle after the write
// when the read is already past it. A value of 0 stops the timer, so a late
// answer then completes the read with no resend.
STV_TEST(meet_c_timeout_write) {
  constexpr uint64_t kWritten = 50;
  constexpr uint64_t kSlack = 16;
  bring_up(env);
  FabricLog fabric(env);
  env.per_cycle = [&](uint64_t c) { fabric.sample(c); };

  struct Case {
    uint64_t before;
    uint64_t after;
    uint64_t resend = 0;  // cycles after the read left, 0 for none
    uint64_t earliest = 0;
    bool completed = false;
    uint32_t timeouts = 0;
  };
  std::vector<Case> cases = {{0x1000, 100}, {0x1000, 30}, {0x1000, 50}, {0x1000, 51}, {0x1000, 52},
                             {0x1000, 53},  {0x1000, 56}, {100, 400},   {100, 0}};
  int index = 0;
  for (Case& k : cases) {
    if (Log::get().stopped()) break;
    const uint64_t a = kArea + 0x30000 + 0x40 * uint64_t(index++);
    set_timeout(env, k.before);
    env.run(4);
    const uint32_t timeouts = read(env, reg::cnt_err(reg::kFabTimeoutClass));

    // First answer lost, or held when the timer is to stop
    bool first_seen = false;
    const bool stop = k.after == 0;
    env.home.answer_rule = [&first_seen, stop](int, int op, bool repeat) {
      if ((op == REQ_RD_SHARED || op == REQ_RD_UNIQUE) && !repeat && !first_seen) {
        first_seen = true;
        return int(stop ? ANSWER_HOLD : ANSWER_LOSE);
      }
      return int(ANSWER_SEND);
    };
    const int sent = fabric.count(REQ_RD_SHARED);
    OpP load = env.core.load(0, a);
    env.run_until([&] { return fabric.count(REQ_RD_SHARED) > sent; }, 200, "the read");
    const SentReq* read_req = fabric.last(REQ_RD_SHARED, line_of(a));
    if (!read_req) {
      clear_rules(env);
      break;
    }
    const uint64_t left = read_req->cycle;
    const int id = read_req->req.id;

    // New value while the timer runs
    env.run_until([&] { return env.cycle() + 1 >= left + kWritten; }, 200, "the write cycle");
    const uint64_t write = write_now(env, reg::kFabTimeout, uint32_t(k.after));
    env.home.config().fab_timeout = stop ? k.before : k.after;
    k.earliest = stop ? 0 : std::max(left + k.after, write + 2) + 3 - left;

    if (!stop) {
      env.run_until([&] { return fabric.count(REQ_RD_SHARED, line_of(a), left + 1, 1) > 0; },
                    left + k.earliest + 400 - env.cycle(), "the resend");
    } else {
      // Stopped timer, answer released well past the old value
      env.run(3 * k.before);
      EXPECT(env, env.home.release_answers(id) >= 1, "the first answer was not held");
    }
    const SentReq* resend = fabric.last(REQ_RD_SHARED, line_of(a));
    k.resend = resend && resend->req.resend && resend->cycle > left ? resend->cycle - left : 0;
    env.wait(load);
    k.completed = load->ld_rsp.status == LD_OK;
    k.timeouts = read(env, reg::cnt_err(reg::kFabTimeoutClass)) - timeouts;
    clear_rules(env);
    env.wait_idle();
    env.run(2 * std::max(k.before, k.after));
  }
  set_timeout(env, reg::kFabTimeoutReset);
  env.per_cycle = nullptr;

  // Resends against the new values
  printf("meet_c_timeout_write: value before, value written %llu cycles after the read, resend cycle after the "
         "read, earliest allowed:\n",
         (unsigned long long)kWritten);
  for (const Case& k : cases)
    printf("  %llu %llu %llu %llu\n", (unsigned long long)k.before, (unsigned long long)k.after,
           (unsigned long long)k.resend, (unsigned long long)k.earliest);
  for (const Case& k : cases) {
    EXPECT(env, k.completed, "value %llu written: the load did not return LD_OK", (unsigned long long)k.after);
    if (k.after) {
      EXPECT(env, k.resend >= k.earliest && k.resend <= k.earliest + kSlack,
             "value 0x%llx, then %llu written %llu cycles after the read left: resend %llu cycles after the read, "
             "%llu to %llu expected",
             (unsigned long long)k.before, (unsigned long long)k.after, (unsigned long long)kWritten,
             (unsigned long long)k.resend, (unsigned long long)k.earliest, (unsigned long long)(k.earliest + kSlack));
      EXPECT(env, k.timeouts == 1, "value %llu written: CNT_ERR_FAB_TIMEOUT rose by %u, 1 expected",
             (unsigned long long)k.after, k.timeouts);
    } else {
      EXPECT(env, k.resend == 0 && k.timeouts == 0,
             "value 0 written: the read was resent %llu cycles after it left and %u timeouts were counted",
             (unsigned long long)k.resend, k.timeouts);
    }
  }
}

// =============================================================================
// Scrub action on a copy-pending line
// =============================================================================
namespace {

// Thread 0's second clean copy of dirty X waits for the held RSP_COMP of its
// first one, and thread 1's tracked store to dirty Y, the line before X in
// the scrubber's order, then waits for its own copy
uint64_t copy_waits_behind_x(Env& env, PortWatch& watch, uint64_t x, uint64_t y, int held) {
  for (int word = 0; word < 2; ++word) {
    env.do_store(0, x + 8 * uint64_t(word), 0x1100000000000000ull | uint64_t(word));
    env.do_store(0, y + 8 * uint64_t(word), 0x2200000000000000ull | uint64_t(word));
  }
  env.do_tx(0, OP_TXSTAT);
  env.wait_idle();
  const uint64_t from = env.cycle();

  // First copy of X, its RSP_COMP held
  const int latency_min = env.home.config().latency_min;
  const int latency_max = env.home.config().latency_max;
  env.home.config().latency_min = held;
  env.home.config().latency_max = held;
  env.do_tx(0, OP_TXBEGIN);
  env.core.store(0, x, 0x3300000000000000ull);
  env.run_until([&] { return watch.first(REQ_WB_KEEP_EXCL, line_of(x), from) != 0; }, 400,
                "the first clean copy of X");
  env.run(4);
  env.home.config().latency_min = latency_min;
  env.home.config().latency_max = latency_max;
  OpP commit = env.do_tx(0, OP_TXEND);
  EXPECT(env, commit->tx_rsp.status == TX_OK, "the first transaction of thread 0 returned %s",
         tx_status(commit->tx_rsp.status));

  // Second copy of X, then the tracked store to Y
  env.do_tx(0, OP_TXBEGIN);
  env.core.store(0, x + 8, 0x4400000000000000ull);
  env.run(20);
  env.do_tx(1, OP_TXBEGIN);
  OpP store = env.core.store(1, y, 0x5500000000000000ull);
  env.run_until([&] { return store->accepted; }, 200, "the tracked store to Y");
  env.run(10);
  return from;
}

}  // namespace

// Word 2 of dirty Y takes a single-bit or a double-bit error. Thread 1's
// tracked store to word 0 then makes Y copy-pending behind a held copy of X,
// and the scrubber sweeps the cache while Y's copy waits. The scrubber must
// meet the committed word in the bank. A corrected word is written back and
// the copy later sends it. An uncorrectable one aborts thread 1 with ECC,
// the abort cancels the copy and keeps Y valid and dirty, and the word then
// reads as poisoned and leaves poisoned.
STV_TEST(meet_c_scrub_copy_pending) {
  constexpr int kHeld = 3000;
  bring_up(env);
  env.apb_write(reg::kCtrl, 0);
  set_timeout(env, 0x2000);
  PortWatch watch(env);
  WritebackLog log(env, watch);

  for (int pass = 0; pass < 2 && !Log::get().stopped(); ++pass) {
    const bool double_bit = pass == 1;
    const uint64_t x = kArea + 0x40000 + kLineBytes * uint64_t(40 + 40 * pass);
    const uint64_t y = x - kLineBytes;
    const uint64_t word2 = y + 16;
    const uint64_t value = 0x5c5c000000000000ull | uint64_t(pass);
    const int cls = double_bit ? reg::kDataUe : reg::kDataCe;
    const uint32_t irq_bit = double_bit ? reg::kIrqUe : reg::kIrqCe;
    if (double_bit) {
      env.ref.provoked.ecc = true;
      env.ref.provoked.poison = true;
    }

    // Y present, then the error with the store of word 2
    env.do_load(0, y);
    env.wait_idle();
    env.apb_write(reg::kErrStatus, 1);
    if (!arm(env, reg::kInjData, double_bit ? 3 : 1, 5, 40)) return;
    env.do_store(0, word2, value);
    if (!injected(env)) return;
    env.do_tx(0, OP_TXBEGIN);
    env.do_tx(0, OP_TXEND);
    const uint32_t count0 = read(env, reg::cnt_err(cls));

    // Y copy-pending behind X's copy
    const uint64_t from = copy_waits_behind_x(env, watch, x, y, kHeld);
    const uint32_t count1 = read(env, reg::cnt_err(cls));
    EXPECT(env, count1 == count0, "pass %d: the error was counted %u times before the scrub", pass, count1 - count0);

    // Scrub sweep while Y's copy waits, its event seen on irq_o
    env.apb_write(reg::kErrStatus, 1);
    env.apb_write(reg::kIrqStatus, 0xff);
    env.apb_write(reg::kIrqEnable, irq_bit);
    env.apb_write(reg::kScrubInterval, 1);
    env.apb_write(reg::kCtrl, 1);
    env.run_until([&] { return env.out_.irq; }, kHeld - 800, "the scrubber's error event");
    const bool before_copy = watch.first(REQ_WB_KEEP_EXCL, line_of(y), from) == 0;
    env.apb_write(reg::kCtrl, 0);
    env.apb_write(reg::kIrqEnable, 0);
    EXPECT(env, before_copy, "pass %d: Y's copy had left before the scrubber found its word", pass);
    const uint32_t count2 = read(env, reg::cnt_err(cls));
    EXPECT(env, count2 == count1 + 1, "pass %d: %s rose by %u in the sweep, 1 expected", pass,
           double_bit ? "DATA_UE" : "DATA_CE", count2 - count1);
    const uint64_t logged = err_addr(env);
    EXPECT(env, logged == word2, "pass %d: the log holds address 0x%llx, 0x%llx expected", pass,
           (unsigned long long)logged, (unsigned long long)word2);

    // Copies answered, then both transactions end
    env.wait_idle(20000);
    OpP end = env.do_tx(1, OP_TXEND);
    OpP other = env.do_tx(0, OP_TXEND);
    env.wait_idle();
    const uint64_t after = env.cycle();
    EXPECT(env, other->tx_rsp.status == TX_OK, "pass %d: thread 0's TXEND returned %s", pass,
           tx_status(other->tx_rsp.status));
    if (!double_bit) {
      EXPECT(env, end->tx_rsp.status == TX_OK, "pass 0: TXEND returned %s cause %s, OK expected",
             tx_status(end->tx_rsp.status), cause_name(end->tx_rsp.cause));
      const WritebackLog::Entry* copy = log.first(REQ_WB_KEEP_EXCL, line_of(y), from);
      EXPECT(env, copy && copy->beats == 2, "pass 0: Y's copy did not leave with two beats");
      if (copy)
        EXPECT(env, copy->data.word[2] == value && !(copy->data.poison & (1u << 2)),
               "pass 0: Y's copy sent word 2 as 0x%llx poison %d, 0x%llx expected",
               (unsigned long long)copy->data.word[2], (copy->data.poison >> 2) & 1, (unsigned long long)value);
      OpP again = env.do_load(0, word2);
      EXPECT(env, again->ld_rsp.status == LD_OK && again->ld_rsp.data == value,
             "pass 0: word 2 reads %s 0x%llx after the commit", status_name(again->ld_rsp.status),
             (unsigned long long)again->ld_rsp.data);
      const uint32_t count3 = read(env, reg::cnt_err(cls));
      EXPECT(env, count3 == count2, "pass 0: DATA_CE rose by %u more after the scrubber's correction",
             count3 - count2);
    } else {
      EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.cause == CAUSE_ECC,
             "pass 1: TXEND returned %s cause %s, ABORTED with ECC expected", tx_status(end->tx_rsp.status),
             cause_name(end->tx_rsp.cause));
      EXPECT(env, end->tx_rsp.conflict_valid && end->tx_rsp.conflict_addr == y,
             "pass 1: ECC abort address 0x%llx valid %d, 0x%llx expected",
             (unsigned long long)end->tx_rsp.conflict_addr, end->tx_rsp.conflict_valid, (unsigned long long)y);
      EXPECT(env, watch.first(REQ_WB_KEEP_EXCL, line_of(y), from) == 0, "pass 1: Y's cancelled copy was sent");
      OpP word0 = env.do_load(0, y);
      EXPECT(env, word0->ld_rsp.status == LD_OK && watch.reads(line_of(y), after) == 0,
             "pass 1: word 0 of Y read %s with %d fabric reads, a hit expected", status_name(word0->ld_rsp.status),
             watch.reads(line_of(y), after));
      OpP poisoned = env.do_load(0, word2);
      EXPECT(env, poisoned->ld_rsp.status == LD_POISON, "pass 1: word 2 of Y read %s, LD_POISON expected",
             status_name(poisoned->ld_rsp.status));
      const uint32_t count3 = read(env, reg::cnt_err(cls));
      printf("meet_c_scrub_copy_pending: DATA_UE rose by %u more on the later read\n", count3 - count2);
    }

    // Y leaves with the committed image
    env.home.send_snoop_to_l1(SNP_INV, line_of(y), env.cycle());
    env.wait_idle();
    const LineData& memory = env.home.memory(line_of(y));
    for (int word = 0; word < 2; ++word) {
      const uint64_t want = env.serial.committed(y + 8 * uint64_t(word));
      EXPECT(env, memory.word[word] == want, "pass %d: memory word %d of Y holds 0x%llx, 0x%llx expected", pass,
             word, (unsigned long long)memory.word[word], (unsigned long long)want);
    }
    if (double_bit)
      EXPECT(env, memory.poison & (1u << 2), "pass 1: word 2 of Y reached memory unpoisoned");
    else
      EXPECT(env, memory.word[2] == value && !(memory.poison & (1u << 2)),
             "pass 0: memory word 2 of Y holds 0x%llx poison %d", (unsigned long long)memory.word[2],
             (memory.poison >> 2) & 1);
  }
  env.apb_write(reg::kCtrl, reg::kCtrlReset);
}

// =============================================================================
// Read-set eviction and an invalidating snoop
// =============================================================================
// Thread 0 reads dirty line R in a transaction and then reads further lines
// of R's set until R is evicted as WB_KEEP_SHARED. The further lines are read
// in the transaction too, because R stayed while the others were untracked. An
// SNP_INV of R arrives a swept number of cycles around the cycle in which
// that eviction was seen in a first round with no snoop. Wherever R is at the
// snoop, in the L1, in the writeback buffer or only in the signature, the
// snoop must abort thread 0, and memory must end with R's data.
STV_TEST(meet_c_read_eviction_snoop) {
  constexpr int kFill = 12;
  bring_up(env);
  env.home.config().latency_min = 20;
  env.home.config().latency_max = 20;
  FabricLog fabric(env);
  Notes notes(env);
  std::vector<std::pair<uint64_t, int>> answers;
  const auto previous = env.home.on_snoop_answered;
  env.home.on_snoop_answered = [&](uint64_t c, const FabSnp& snp, int op) {
    if (previous) previous(c, snp, op);
    answers.push_back({c, op});
  };

  int evicting = -1;
  int64_t lead = 0;
  std::map<int, std::string> seen;
  bool reached_before = false;
  bool reached_after = false;
  for (int round = 0; round <= 31 && !Log::get().stopped(); ++round) {
    const bool calibrate = round == 0;
    const int offset = round - 20;
    const uint64_t r = kArea + 0x60000 + 0x40 * uint64_t(round);
    const uint64_t value = 0x9900000000000000ull | uint64_t(round);

    // R dirty, then in thread 0's read set
    env.do_store(1, r, value);
    env.do_tx(1, OP_TXSTAT);
    env.wait_idle();
    env.do_tx(0, OP_TXBEGIN);
    env.do_load(0, r);
    const uint64_t start = env.cycle();

    // Fill the set, with the snoop around the eviction
    uint64_t snooped = 0;
    const size_t answered = answers.size();
    for (int k = 1; k <= kFill; ++k) {
      const uint64_t line = r + kSetStride * uint64_t(k);
      if (calibrate || k != evicting) {
        OpP load = env.do_load(0, line);
        const SentReq* sent = fabric.last(REQ_WB_KEEP_SHARED, line_of(r));
        if (calibrate && evicting < 0 && sent && sent->cycle >= start) {
          evicting = k;
          lead = int64_t(sent->cycle) - int64_t(load->accept_cycle);
        }
        continue;
      }
      OpP load = env.core.load(0, line);
      env.run_until([&] { return load->accepted; }, 200, "the evicting load");
      const uint64_t target = uint64_t(int64_t(load->accept_cycle) + lead + offset);
      if (env.cycle() < target) env.run(target - env.cycle());
      snooped = env.cycle();
      env.home.send_snoop_to_l1(SNP_INV, line_of(r), snooped);
      env.wait(load);
    }
    if (calibrate) {
      const SentReq* sent = fabric.last(REQ_WB_KEEP_SHARED, line_of(r));
      EXPECT(env, evicting > 0 && sent, "no load of the set evicted R as WB_KEEP_SHARED");
      if (evicting <= 0 || !sent) return;
      env.do_tx(0, OP_TXEND);
      env.wait_idle();
      continue;
    }
    if (!snooped) {
      env.home.send_snoop_to_l1(SNP_INV, line_of(r), env.cycle());
      snooped = env.cycle();
    }
    env.run_until([&] { return answers.size() > answered; }, 2000, "the snoop answer");
    env.run_until([&] { return notes.count(0, start) > 0; }, 400, "the abort of thread 0");
    OpP end = env.do_tx(0, OP_TXEND);
    env.wait_idle();

    // Where R was at the snoop
    const SentReq* sent = fabric.last(REQ_WB_KEEP_SHARED, line_of(r));
    const bool evicted = sent && sent->cycle >= start;
    const int64_t distance = evicted ? int64_t(snooped) - int64_t(sent->cycle) : -1000;
    seen[offset] = evicted ? std::to_string(distance) : "in";
    reached_before |= !evicted;
    reached_after |= evicted && distance > 0;
    EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.cause == CAUSE_CONFLICT_EXT &&
                    end->tx_rsp.conflict_addr == r && notes.count(0, start) == 1,
           "offset %d (snoop minus eviction %lld): TXEND %s cause %s address 0x%llx with %d notes, one CONFLICT_EXT "
           "abort at 0x%llx expected",
           offset, (long long)distance, tx_status(end->tx_rsp.status), cause_name(end->tx_rsp.cause),
           (unsigned long long)end->tx_rsp.conflict_addr, notes.count(0, start), (unsigned long long)r);
    const uint64_t memory = env.home.memory(line_of(r)).word[0];
    EXPECT(env, memory == value, "offset %d: memory holds 0x%llx for R, 0x%llx expected", offset,
           (unsigned long long)memory, (unsigned long long)value);
  }

  env.home.on_snoop_answered = previous;
  printf("meet_c_read_eviction_snoop: load %d evicts R, its WB_KEEP_SHARED %lld cycles after its acceptance\n",
         evicting, (long long)lead);
  print_sweep("meet_c_read_eviction_snoop: offset, snoop minus eviction REQ (in: R not evicted)", seen);
  EXPECT(env, reached_before && reached_after, "the sweep did not reach both sides of the eviction");
}
