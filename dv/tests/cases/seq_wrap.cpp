// =============================================================================
// seq_wrap.cpp : misses of an aborted transaction answered many TXBEGINs later
// =============================================================================
#include <cstdio>
#include <string>
#include <vector>

#include "order_steps.h"
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x804380d8ull;
constexpr uint64_t kRoundStride = 0x1040;
constexpr uint64_t kReadLine = 0x800;
constexpr uint32_t kLongTimeout = 0xffff;
constexpr uint64_t kStoreValue = 0x5ee9a11a5ee90000ull;
constexpr uint64_t kSiblingValue = 0x0b0e5eed0b0e0000ull;
constexpr int kBetween[] = {0, 1, 254, 255, 256, 257, 511};

enum Miss { kOwnLoad, kJoinedLoad, kStore };
const char* const kMissName[] = {"own load miss", "load joined to a sibling miss", "store miss"};

// =============================================================================
// One round
// =============================================================================
class Rounds {
 public:
  Rounds(Env& env, const char* name) : env_(env), log_(env, name) {}

  void run(const std::vector<Miss>& kinds) {
    env_.apb_write(reg::kCtrl, 0);
    env_.apb_write(reg::kFabTimeout, kLongTimeout);
    env_.home.config().fab_timeout = kLongTimeout;
    env_.core.txabort_passes_loads = true;
    for (Miss kind : kinds)
      for (int between : kBetween) {
        if (Log::get().stopped()) break;
        log_.begin(std::string(kMissName[kind]) + ", " + std::to_string(between) + " transactions between");
        one(kind, between);
        log_.end();
      }
    env_.core.txabort_passes_loads = false;
    log_.summary();
  }

 private:
  void tx(int op, int status, int depth) {
    OpP rsp = env_.do_tx(0, op);
    log_.expect(rsp->done && rsp->tx_rsp.status == status && rsp->tx_rsp.depth == depth,
                "%s returned status %d depth %d, %d and %d expected", op_name(op), rsp->tx_rsp.status,
                rsp->tx_rsp.depth, status, depth);
  }

  void one(Miss kind, int between) {
    const int round = log_.round();
    const uint64_t word = kBase + kRoundStride * uint64_t(round);
    const uint64_t read_word = word + kReadLine;
    const uint64_t old_value = env_.home.memory(line_of(word)).word[(word >> 3) & 7];
    const uint64_t tag = uint64_t(round) << 4;
    FillHold hold(env_);

    // Notes of thread 0
    AbortNotes notes;
    env_.per_cycle = [&](uint64_t cycle) { notes.sample(env_, cycle); };

    // The miss of the first transaction, held at the home node
    OpP sibling_load;
    OpP load;
    OpP store;
    if (kind == kStore) env_.do_load(0, read_word);
    hold.arm(word);
    if (kind == kJoinedLoad) {
      sibling_load = env_.core.load(1, word, SIZE_8, 1);
      if (!hold.wait_held()) return stop();
    }
    tx(OP_TXBEGIN, TX_OK, 1);
    if (kind == kStore) {
      env_.do_load(0, read_word);
      store = env_.core.store(0, word, kStoreValue | tag);
      if (!hold.wait_held()) return stop();

      // A sibling store to the read line aborts the transaction, which drops
      // the parked store
      env_.do_store(1, read_word, kSiblingValue | tag);
      env_.run_until([&] { return notes.cycle[0] != 0; }, 400, "the abort note of thread 0");
      log_.expect(notes.cause[0] == CAUSE_CONFLICT_SIB, "the abort note had cause %s, CONFLICT_SIB expected",
                  cause_name(notes.cause[0]));
    } else {
      load = env_.core.load(0, word, SIZE_8, 0);
      env_.run_until([&] { return load->accepted; }, 400, "the acceptance of the load");
      if (kind == kOwnLoad && !hold.wait_held()) return stop();
      env_.run(8);
    }
    tx(OP_TXABORT, TX_ABORTED, 0);

    // Later transactions, then the open one
    for (int i = 0; i < between && !Log::get().stopped(); ++i) {
      tx(OP_TXBEGIN, TX_OK, 1);
      tx(OP_TXABORT, TX_ABORTED, 0);
    }
    tx(OP_TXBEGIN, TX_OK, 1);
    if (Log::get().stopped()) return stop();
    notes.clear();
    log_.expect(!load || !load->done, "the held load answered %s before the fill was released",
                load ? status_name(load->ld_rsp.status) : "");

    // The fill arrives
    hold.release();
    if (load) env_.wait(load, 4000);
    if (sibling_load) env_.wait(sibling_load, 4000);
    env_.wait_idle(10000);
    if (load)
      log_.expect(load->done && load->ld_rsp.status == LD_ABORTED,
                  "the held load returned %s 0x%llx, LD_ABORTED expected", status_name(load->ld_rsp.status),
                  (unsigned long long)load->ld_rsp.data);
    if (sibling_load)
      log_.expect(sibling_load->done && sibling_load->ld_rsp.status == LD_OK &&
                      sibling_load->ld_rsp.data == old_value,
                  "thread 1's load returned %s 0x%llx, LD_OK 0x%llx expected",
                  status_name(sibling_load->ld_rsp.status), (unsigned long long)sibling_load->ld_rsp.data,
                  (unsigned long long)old_value);

    // The dropped store is not visible, and a sibling load finds no W of it
    if (store) {
      OpP seen = env_.do_load(1, word);
      log_.expect(seen->ld_rsp.status == LD_OK && seen->ld_rsp.data == old_value && seen->replays == 0,
                  "thread 1's load after the fill returned %s 0x%llx after %d replays, LD_OK 0x%llx expected",
                  status_name(seen->ld_rsp.status), (unsigned long long)seen->ld_rsp.data, seen->replays,
                  (unsigned long long)old_value);
    }

    // The open transaction holds nothing of the line, so a snoop spares it
    env_.home.send_snoop_to_l1(SNP_INV, line_of(word), env_.cycle());
    env_.wait_idle(10000);
    OpP end = env_.do_tx(0, OP_TXEND);
    log_.expect(!notes.cycle[0] && end->tx_rsp.status == TX_OK,
                "the open transaction ended with status %d cause %s (note %s), a commit expected",
                end->tx_rsp.status, cause_name(end->tx_rsp.cause),
                notes.cycle[0] ? cause_name(notes.cause[0]) : "none");
    const uint64_t memory = env_.home.memory(line_of(word)).word[(word >> 3) & 7];
    log_.expect(memory == old_value, "memory holds 0x%llx for the word, 0x%llx expected", (unsigned long long)memory,
                (unsigned long long)old_value);
    env_.per_cycle = nullptr;
    log_.trace();
  }

  void stop() { env_.per_cycle = nullptr; }

  Env& env_;
  RoundLog log_;
};

}  // namespace

// =============================================================================
// Tests
// =============================================================================
// FAB_TIMEOUT is 0xffff, so a held answer is never resent. Thread 0 begins a
// transaction whose tracked load of a cold line waits for the held fill,
// either on its own miss or joined to an untracked miss of thread 1, and then
// aborts it. After a given number of further TXBEGIN and TXABORT pairs the
// thread opens one more transaction, and the fill is released. The load must
// return LD_ABORTED, and an SNP_INV of the line must leave the open
// transaction to commit.
STV_TEST(seq_wrap_waiting_load) {
  bring_up(env);
  Rounds(env, "seq_wrap_waiting_load").run({kOwnLoad, kJoinedLoad});
}

// The same with a tracked store miss. TXABORT cannot pass a parked store of
// its thread, so a sibling store to a line the transaction read aborts it
// first and the store is dropped. Its data must never be seen, and the open
// transaction must hold no W for the line.
STV_TEST(seq_wrap_waiting_store) {
  bring_up(env);
  Rounds(env, "seq_wrap_waiting_store").run({kStore});
}
