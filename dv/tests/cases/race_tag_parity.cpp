// =============================================================================
// race_tag_parity.cpp : lookups of a line whose tag fails in one copy
// =============================================================================
#include "race_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase       = 0x83800000ull;
constexpr int      kFirst      = -4;
constexpr int      kLast       = 8;
constexpr int      kTagBits    = 32;  // tag and its parity bit in the default geometry
constexpr int      kRepairRead = 2;   // cycles from the failing lookup to the repair's read

enum Lookup { LOAD_PORT0, LOAD_PORT1, STORE };

const char* lookup_name(int lookup) {
  switch (lookup) {
    case LOAD_PORT0: return "load on port 0";
    case LOAD_PORT1: return "load on port 1";
    default:         return "store";
  }
}

class ReadWire {
 public:
  explicit ReadWire(Env& env) : env_(env) {
    env.per_cycle = [this](uint64_t c) {
      const DutOutputs& out = env_.out_;
      if (out.req_valid && !out.req.resend && out.req.op <= REQ_UPGRADE) reads.push_back({c, out.req.line});
    };
  }
  ~ReadWire() { env_.per_cycle = nullptr; }
  int count(uint64_t addr, uint64_t from) const {
    int n = 0;
    for (const auto& r : reads) n += r.second == line_of(addr) && r.first >= from;
    return n;
  }

 private:
  Env& env_;
  std::vector<std::pair<uint64_t, uint64_t>> reads;
};

struct Round {
  int index = 0;
  int offset = 0;
  int bad = LOAD_PORT0;  // the lookup that reads the failing copy, also the copy number
  int other = LOAD_PORT1;
  int position = 0;
};

OpP lookup(Env& env, int kind, int thread, uint64_t x, uint64_t value) {
  if (kind == STORE) return env.core.store(thread, x + 16, value);
  return env.core.load(thread, x + 8 * uint64_t(kind), SIZE_8, kind);
}

void run_round(Env& env, ReadWire& wire, const Round& r, Tally& tally) {
  const uint64_t x = kBase + 2 * kLineBytes * uint64_t(r.index);
  const int bad_thread = r.index & 1;
  const int other_thread = (r.index >> 1) & 1;
  const uint64_t stored = 0x1f00000000000000ull | uint64_t(r.index);
  char what[200];

  // X installed with its tag flipped in one copy
  env.apb_write(reg::kErrStatus, 1);
  const uint32_t parity0 = read(env, reg::cnt_err(reg::kTagParity));
  const uint32_t fatal0 = read(env, reg::cnt_err(reg::kTagFatal));
  if (!arm(env, reg::kInjTag, 1, r.position, r.position, 1 << r.bad)) return;
  // The missed load is issued again through its own port's copy, so it
  // fills X through a port whose copy keeps its tag
  env.do_load(1, x + 56, SIZE_8, r.bad == LOAD_PORT0 ? 1 : 0);
  if (!injected(env)) return;
  env.wait_idle();
  const uint64_t from = env.cycle();

  // The lookup through the failing copy, and one through a good copy
  OpP bad;
  OpP other;
  uint64_t base = 0;
  place(
      env, r.offset,
      [&] {
        base = env.cycle();
        bad = lookup(env, r.bad, bad_thread, x, stored);
      },
      [&] { other = lookup(env, r.other, other_thread, x, stored + 1); });
  env.wait(bad, 4000);
  env.wait(other, 4000);
  settle(env);
  if (Log::get().stopped()) return;

  const int measured = int(long(other->first_accept) - long(bad->first_accept));
  snprintf(what, sizeof what, "round %d (tag bit %d of copy %d, %s by thread %d, %s by thread %d %d cycles later)",
           r.index, r.position, r.bad, lookup_name(r.bad), bad_thread, lookup_name(r.other), other_thread,
           measured);

  // Replays through the failing copy and in the repair's read cycle only
  if (bad->kind == Op::LOAD)
    EXPECT(env, bad->replays >= 1 && bad->ld_rsp.status == LD_OK,
           "%s: the load through the failing copy returned %s after %d replays", what,
           status_name(bad->ld_rsp.status), bad->replays);
  if (other->kind == Op::LOAD) {
    const int allowed = measured == kRepairRead ? 1 : 0;
    EXPECT(env, other->replays <= allowed && other->ld_rsp.status == LD_OK,
           "%s: the load through a good copy returned %s after %d replays, at most %d allowed", what,
           status_name(other->ld_rsp.status), other->replays, allowed);
    if (other->replays > 0) tally.add(measured, "load through a good copy replayed in the repair's read");
  }

  // The entry repaired: a lookup through the copy hits at once
  OpP again = lookup(env, r.bad == STORE ? LOAD_PORT0 : r.bad, bad_thread, x, stored);
  env.wait(again, 2000);
  if (r.bad != STORE)
    EXPECT(env, again->replays == 0 && again->ld_rsp.status == LD_OK,
           "%s: a later load through the repaired copy returned %s after %d replays", what,
           status_name(again->ld_rsp.status), again->replays);
  OpP word = env.do_load(0, x + 16);
  if (r.bad == STORE || r.other == STORE) {
    const uint64_t want = r.bad == STORE ? stored : stored + 1;
    EXPECT(env, word->ld_rsp.status == LD_OK && word->ld_rsp.data == want,
           "%s: the stored word loads %s 0x%016llx, 0x%016llx expected", what, status_name(word->ld_rsp.status),
           (unsigned long long)word->ld_rsp.data, (unsigned long long)want);
  }

  // No refetch, one line address in the log, no fatal error
  const uint32_t parity = read(env, reg::cnt_err(reg::kTagParity)) - parity0;
  const uint32_t fatal = read(env, reg::cnt_err(reg::kTagFatal)) - fatal0;
  const uint32_t status = read(env, reg::kErrStatus);
  const uint64_t logged = err_addr(env);
  EXPECT(env, wire.count(x, from) == 0, "%s: X was read again %d times, although one copy of its tag held", what,
         wire.count(x, from));
  EXPECT(env, fatal == 0 && parity >= 1, "%s: TAG_PARITY rose by %u and TAG_FATAL by %u", what, parity, fatal);
  EXPECT(env, (status & 1) && ((status >> 4) & 15) == uint32_t(reg::kTagParity) && (status & 4) && logged == x,
         "%s: ERR_STATUS 0x%08x ERR_ADDR 0x%llx, TAG_PARITY at 0x%llx expected", what, status,
         (unsigned long long)logged, (unsigned long long)x);
  tally.add(measured, std::string(lookup_name(r.bad)) + " replayed, TAG_PARITY counted " + std::to_string(parity));
  memory_matches(env, x, kLineWords, what);
}

void series(Env& env, const char* test, int bad) {
  bring_up(env);
  env.ref.provoked.tag = true;
  env.apb_write(reg::kCtrl, 0);
  ReadWire wire(env);
  Tally tally;
  int index = 0;
  for (int other = LOAD_PORT0; other <= STORE; ++other) {
    if (other == bad) continue;
    for (int offset = kFirst; offset <= kLast && !Log::get().stopped(); ++offset, ++index) {
      Round r;
      r.index = index;
      r.offset = offset;
      r.bad = bad;
      r.other = other;
      r.position = (7 * index) % kTagBits;
      run_round(env, wire, r, tally);
    }
  }
  tally.print(test);
}

}  // namespace

// Line X is installed with one tag or parity bit flipped in the copy of load
// port 0, load port 1 or the store pipe. The lookup that reads that copy is
// placed at the base cycle, and a lookup of X through a good copy from 4
// cycles before to 8 cycles after it. A load through the failing copy must
// return LD_REPLAY and then hit. A load through a good copy must hit without
// a replay, except that one accepted 2 cycles after the failing lookup meets
// the repair's read and may replay once. A later load through the repaired
// copy must hit at once, the store must be performed, X must not be fetched
// again, and the error must be logged as TAG_PARITY at X's line address
// without TAG_FATAL (section 9.2).
STV_TEST(race_tag_parity_port0) { series(env, "race_tag_parity_port0", LOAD_PORT0); }
STV_TEST(race_tag_parity_port1) { series(env, "race_tag_parity_port1", LOAD_PORT1); }
STV_TEST(race_tag_parity_store) { series(env, "race_tag_parity_store", STORE); }
