// =============================================================================
// race_store_miss.cpp : store misses around a load miss of their line
// =============================================================================
#include <set>

#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase  = 0x82800000ull;
constexpr int      kFirst = -4;
constexpr int      kLast  = 8;

// Requests and grants of one line
class LineWire {
 public:
  explicit LineWire(Env& env) : env_(env) {
    env.per_cycle = [this](uint64_t c) { sample(c); };
  }
  ~LineWire() { env_.per_cycle = nullptr; }

  void watch(uint64_t addr) {
    line_ = line_of(addr);
    reads = shared = upgrades = shared_grants = 0;
    ids_.clear();
  }

  int reads = 0;
  int shared = 0;
  int upgrades = 0;
  int shared_grants = 0;

 private:
  void sample(uint64_t) {
    const DutOutputs& out = env_.out_;
    const DutInputs& in = env_.in_;
    if (out.req_valid && !out.req.resend && out.req.line == line_ && out.req.op <= REQ_UPGRADE) {
      reads += out.req.op != REQ_UPGRADE;
      shared += out.req.op == REQ_RD_SHARED;
      upgrades += out.req.op == REQ_UPGRADE;
      ids_.insert(out.req.id);
    }
    if (in.rdat_valid && in.rdat.beat == 0 && ids_.count(in.rdat.id) && !in.rdat.exclusive) ++shared_grants;
  }

  Env& env_;
  uint64_t line_ = ~uint64_t(0);
  std::set<int> ids_;
};

struct Round {
  int index = 0;
  int offset = 0;
  int load_thread = 0;
  int store_thread = 0;
  int port = 0;
  bool same_word = true;
  bool held = false;  // the offset is taken from the release of the held fill
};

void run_round(Env& env, LineWire& wire, FillHold& hold, const Round& r, Tally& tally) {
  const uint64_t x = kBase + 2 * kLineBytes * uint64_t(r.index);
  const uint64_t load_addr = x + 8 * uint64_t(r.index % kLineWords);
  const uint64_t store_addr = r.same_word ? load_addr : x + 8 * uint64_t((r.index + 3) % kLineWords);
  const uint64_t stored = 0x4d00000000000000ull | (uint64_t(r.index) << 8) | 0x5a;
  const bool own = r.load_thread == r.store_thread;
  env.home.config().grant_e_alone = (r.index & 2) != 0;
  wire.watch(x);
  const uint64_t old_load = env.serial.committed(load_addr);

  // Load miss, and the store placed around its acceptance or its fill
  OpP load;
  OpP store;
  uint64_t base = 0;
  auto do_load = [&] {
    base = env.cycle();
    load = env.core.load(r.load_thread, load_addr, SIZE_8, r.port);
  };
  auto do_store = [&] { store = env.core.store(r.store_thread, store_addr, stored); };
  if (r.held) {
    hold.arm(x);
    load = env.core.load(r.load_thread, load_addr, SIZE_8, r.port);
    if (!hold.wait_held()) return;
    place(
        env, r.offset,
        [&] {
          base = env.cycle();
          hold.release();
        },
        do_store);
  } else {
    place(env, r.offset, do_load, do_store);
  }
  env.wait(load, 4000);
  env.wait(store, 4000);
  settle(env);
  if (Log::get().stopped()) return;

  const int measured = int(long(store->accept_cycle) - long(r.held ? base : load->first_accept));
  char what[200];
  snprintf(what, sizeof what,
           "round %d (thread %d load on port %d, thread %d store to the %s word %d cycles after the %s)", r.index,
           r.load_thread, r.port, r.store_thread, r.same_word ? "same" : "other", measured,
           r.held ? "release of the load's fill" : "load");

  // One read of the line, and an UPGRADE only for a store behind a shared grant
  EXPECT(env, wire.reads == 1, "%s: the line was read %d times", what, wire.reads);
  const int upgrades_wanted = wire.shared_grants > 0 ? 1 : 0;
  EXPECT(env, wire.upgrades == upgrades_wanted, "%s: %d UPGRADEs after %d shared grants", what, wire.upgrades,
         wire.shared_grants);

  // A load sees its own thread's stores accepted in earlier cycles only. A
  // missed load that an unperformed store of its thread overlaps returns
  // LD_REPLAY, and its new acceptance is then the one that counts.
  EXPECT(env, load->ld_rsp.status == LD_OK, "%s: the load returned %s", what, status_name(load->ld_rsp.status));
  const bool store_first = own && r.same_word && store->accept_cycle < load->accept_cycle;
  if (own && r.same_word && load->ld_rsp.status == LD_OK) {
    const uint64_t want = store_first ? stored : old_load;
    EXPECT(env, load->ld_rsp.data == want,
           "%s: load accepted in %llu and last in %llu, store in %llu: the load returned 0x%016llx, 0x%016llx "
           "expected",
           what, (unsigned long long)load->first_accept, (unsigned long long)load->accept_cycle,
           (unsigned long long)store->accept_cycle, (unsigned long long)load->ld_rsp.data,
           (unsigned long long)want);
  }
  if (own && !r.same_word)
    EXPECT(env, load->ld_rsp.data == old_load, "%s: the load returned 0x%016llx, its word held 0x%016llx", what,
           (unsigned long long)load->ld_rsp.data, (unsigned long long)old_load);

  // The store was performed once
  OpP check = env.do_load(1 - r.store_thread, store_addr);
  EXPECT(env, check->ld_rsp.status == LD_OK && check->ld_rsp.data == stored,
         "%s: the stored word then loads %s 0x%016llx, 0x%016llx stored", what, status_name(check->ld_rsp.status),
         (unsigned long long)check->ld_rsp.data, (unsigned long long)stored);

  std::string outcome = wire.shared ? "RD_SHARED" : "RD_UNIQUE";
  if (wire.upgrades) outcome += " and UPGRADE";
  if (own && r.same_word) outcome += store_first ? ", load saw the store" : ", load saw the old word";
  if (load->replays) outcome += ", load replayed";
  tally.add(measured, outcome);
  memory_matches(env, x, kLineWords, what);
}

void series(Env& env, const char* test, bool held) {
  bring_up(env);
  env.home.config().beat_swap = 0.0;
  LineWire wire(env);
  FillHold hold(env);
  Tally tally;
  int index = 0;
  for (int load_thread = 0; load_thread < kThreads; ++load_thread)
    for (int sibling = 0; sibling < 2; ++sibling)
      for (int port = 0; port < 2; ++port)
        for (int offset = kFirst; offset <= kLast && !Log::get().stopped(); ++offset, ++index) {
          Round r;
          r.index = index;
          r.offset = offset;
          r.load_thread = load_thread;
          r.store_thread = sibling ? 1 - load_thread : load_thread;
          r.port = port;
          r.same_word = (index % 3) != 2;
          r.held = held;
          run_round(env, wire, hold, r, tally);
        }
  tally.print(test);
}

}  // namespace

// A load of either thread misses on line X on port 0 or 1, and a store of
// the same thread or of the sibling to the loaded word, or to another word
// of X, is accepted from 4 cycles before to 8 cycles after the load, so that
// it meets the new MSHR in its allocation and send cycles. The line must be
// read once, with one UPGRADE behind a shared grant, the store must be
// performed, and the load must return the store's bytes only when it is of
// the same thread and accepted after the store (section 4.2).
STV_TEST(race_store_miss_join) { series(env, "race_store_miss_join", false); }

// The load's fill is held, and the store is accepted from 4 cycles before to
// 8 cycles after its release, so that it meets the MSHR as the line is
// handed to its install and written. A store of the same thread to the
// loaded word is younger than the pending load, which must still return the
// old word.
STV_TEST(race_store_miss_fill) { series(env, "race_store_miss_fill", true); }
