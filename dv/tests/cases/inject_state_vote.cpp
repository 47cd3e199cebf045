// =============================================================================
// inject_state_vote.cpp : state-word upsets judged by the valid vote
// =============================================================================
#include <cstdio>

#include "copy_steps.h"
#include "inject.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase       = 0x80f80000ull;
constexpr uint64_t kUpsetLine  = kBase + 0x0c40;  // set 49
constexpr uint64_t kReadLine0  = kBase + 0x2140;  // set 5, thread 0's read set
constexpr uint64_t kReadLine1  = kBase + 0x2480;  // set 18, thread 1's read set
constexpr uint64_t kStored     = 0x5600000000000001ull;
constexpr uint64_t kAbortBound = 400;
constexpr uint64_t kFlushBound = 2000;

constexpr int kBitR0        = 2;
constexpr int kBitExclusive = 5;
constexpr int kBitDirty     = 6;
constexpr int kBitValid     = 7;
constexpr int kBitParity    = 8;

enum Start { kModified, kExclusive, kShared };

// The single-line state write that takes the flip
enum Carrier {
  kTrackedLoad,   // R0 update of thread 0's tracked load
  kSnoopInv,      // invalidate of a SNP_INV
  kSnoopShared,   // downgrade of a SNP_SHARED
  kUeInvalidate,  // invalidate of a clean line by an uncorrectable word
};

struct Case {
  const char* name;
  Start start;
  Carrier carrier;
  int bit;
  bool taken_valid;
};

const char* kStartName[]   = {"modified", "exclusive", "shared"};
const char* kCarrierName[] = {"tracked load", "SNP_INV", "SNP_SHARED", "uncorrectable-word invalidate"};

// Counters read around the upset
struct Counts {
  uint32_t parity = 0;
  uint32_t data_ue = 0;
  uint32_t abort[2] = {0, 0};

  void take(Env& env) {
    parity = read(env, reg::cnt_err(reg::kStateParity));
    data_ue = read(env, reg::cnt_err(reg::kDataUe));
    for (int t = 0; t < 2; ++t) abort[t] = read(env, reg::cnt_abort(t, CAUSE_TXS_PARITY));
  }
};

// =============================================================================
// Line state before the upset
// =============================================================================
bool make_start(Env& env, PortWatch& watch, const Case& c, uint64_t a) {
  if (c.carrier == kUeInvalidate) {
    // One data bit and one check bit, so the syndrome never reads as poison
    if (!arm(env, reg::kInjData, 3, 5, 66)) return false;
    env.do_load(1, a + 8);
    if (!injected(env)) return false;
  } else if (c.start == kModified) {
    env.do_store(0, a + 8, kStored);
    env.do_tx(0, OP_TXSTAT);
  } else {
    env.do_load(0, a + 8);
  }
  env.wait_idle();

  if (c.start == kShared) {
    env.home.send_snoop_to_l1(SNP_SHARED, line_of(a), env.cycle());
    env.run_until([&] { return watch.snoop(line_of(a)).answered != 0; }, kAbortBound, "the answer to the SNP_SHARED");
    EXPECT(env, watch.snoop(line_of(a)).answer == SRSP_ACK,
           "%s: the SNP_SHARED of exclusive clean A was answered %d, SRSP_ACK expected", c.name,
           watch.snoop(line_of(a)).answer);
    env.wait_idle();
  }
  return !Log::get().stopped();
}

// =============================================================================
// Access that writes the flipped word
// =============================================================================
void carry_flip(Env& env, PortWatch& watch, const Case& c, uint64_t a, uint64_t from) {
  const uint64_t line = line_of(a);

  if (c.carrier == kTrackedLoad) {
    env.do_load(0, a + 8);
    EXPECT(env, watch.reads(line, from) == 0,
           "%s: the tracked load of A sent %d requests for the line, so A was not resident", c.name,
           watch.reads(line, from));
    return;
  }

  if (c.carrier == kSnoopInv || c.carrier == kSnoopShared) {
    const int op = c.carrier == kSnoopInv ? SNP_INV : SNP_SHARED;
    env.home.send_snoop_to_l1(op, line, env.cycle());
    env.run_until([&] { return watch.snoop(line).answered != 0; }, kAbortBound, "the answer to the snoop of A");
    const PortWatch::Snoop& snoop = watch.snoop(line);
    const int want = c.start == kModified ? SRSP_ACK_DATA : SRSP_ACK;
    EXPECT(env, snoop.answer == want, "%s: the %s of %s A was answered %d, %d expected", c.name,
           kCarrierName[c.carrier], kStartName[c.start], snoop.answer, want);
    if (c.start == kModified) {
      env.run_until([&] { return watch.snoop(line).beats == 2; }, 50, "the snoop data of A");
      EXPECT(env, watch.snoop(line).data.word[1] == kStored,
             "%s: the snoop data of A carries 0x%llx in word 1, 0x%llx expected", c.name,
             (unsigned long long)watch.snoop(line).data.word[1], (unsigned long long)kStored);
    }
    return;
  }

  // Thread 0 is suspended, so its loads are plain. The fill put the
  // uncorrectable word in word 0, unless a bank was taken, so the words are
  // read in turn until one is found.
  const uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));
  for (int word = 0; word < kLineWords && read(env, reg::cnt_err(reg::kDataUe)) == ue0; ++word) {
    const uint64_t addr = a + 8 * uint64_t(word);
    const uint64_t want = env.serial.committed(addr);
    OpP load = env.do_load(0, addr);
    EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
           "%s: plain load of word %d returned %s 0x%llx, LD_OK 0x%llx expected", c.name, word,
           status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
    if (Log::get().stopped()) return;
  }
  EXPECT(env, watch.reads(line, from) == 1,
         "%s: %d requests for A followed the uncorrectable word, one refetch expected", c.name,
         watch.reads(line, from));
}

// =============================================================================
// One upset
// =============================================================================
void vote(Env& env, const Case& c) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = c.taken_valid;
  env.ref.provoked.ecc = c.carrier == kUeInvalidate;
  PortWatch watch(env);
  WritebackLog log(env, watch);
  const uint64_t a = kUpsetLine;
  const uint64_t line = line_of(a);

  if (!make_start(env, watch, c, a)) return;
  const uint64_t b = a + kWayStride;
  env.do_load(1, b);
  env.wait_idle();

  // Both threads in a transaction on lines of other sets
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(1, kReadLine1);
  env.do_tx(0, OP_TXBEGIN);
  env.do_load(0, kReadLine0);
  if (c.carrier == kUeInvalidate) env.do_tx(0, OP_TXSUSPEND);
  env.apb_write(reg::kErrStatus, 1);
  Counts before;
  before.take(env);

  const uint64_t from = env.cycle();
  if (!arm(env, reg::kInjState, 1, c.bit, c.bit)) return;
  carry_flip(env, watch, c, a, from);
  if (!injected(env)) return;

  // Both threads abort with TXS_PARITY
  env.run_until([&] { return env.ref.thread(0).doomed && env.ref.thread(1).doomed; }, kAbortBound,
                "both threads to abort with TXS_PARITY");
  for (int t = 0; t < 2; ++t) {
    OpP end = env.do_tx(t, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.depth == 0 && end->tx_rsp.cause == CAUSE_TXS_PARITY,
           "%s: thread %d TXEND returned status %d depth %d cause %s, ABORTED at depth 0 with TXS_PARITY expected",
           c.name, t, end->tx_rsp.status, end->tx_rsp.depth, cause_name(end->tx_rsp.cause));
  }

  // A leaves once as a poisoned WB_FULL, or never
  auto flushed = [&] {
    const WritebackLog::Entry* full = log.first(REQ_WB_FULL, line, from);
    return full && full->beats == 2;
  };
  for (uint64_t waited = 0; waited < kFlushBound && (!c.taken_valid || !flushed()) && !Log::get().stopped(); ++waited)
    env.tick();
  env.wait_idle(10000);
  const WritebackLog::Entry* full = log.first(REQ_WB_FULL, line, from);
  const size_t writebacks = log.of(line, from).size();
  if (c.taken_valid)
    EXPECT(env, full && full->beats == 2 && full->data.poison == 0xff && writebacks == 1,
           "%s: within %llu cycles A left in %zu writebacks, the WB_FULL with poison mask 0x%02x, one WB_FULL with "
           "every word poisoned expected",
           c.name, (unsigned long long)kFlushBound, writebacks, full ? full->data.poison : 0);
  else
    EXPECT(env, writebacks == 0,
           "%s: A was taken as valid and left in %zu writebacks, the first a %s with poison mask 0x%02x, none "
           "expected for a line taken as invalid",
           c.name, writebacks, writebacks ? req_name(log.of(line, from)[0]->op) : "-",
           writebacks ? log.of(line, from)[0]->data.poison : 0);

  // Counters and log
  Counts after;
  after.take(env);
  const uint32_t ue_added = c.carrier == kUeInvalidate ? 1 : 0;
  EXPECT(env, after.parity == before.parity + 1 && after.abort[0] == before.abort[0] + 1 &&
                  after.abort[1] == before.abort[1] + 1 && after.data_ue == before.data_ue + ue_added,
         "%s: STATE_PARITY +%u, TXS_PARITY aborts +%u and +%u, DATA_UE +%u, 1, 1, 1 and %u expected", c.name,
         after.parity - before.parity, after.abort[0] - before.abort[0], after.abort[1] - before.abort[1],
         after.data_ue - before.data_ue, ue_added);
  if (c.carrier == kUeInvalidate) {
    const uint32_t status = read(env, reg::kErrStatus);
    const uint32_t overflow = read(env, reg::kErrOverflow);
    EXPECT(env, (status & 1) && ((status >> 4) & 15) == uint32_t(reg::kDataUe) && overflow == 1,
           "%s: ERR_STATUS 0x%08x ERR_OVERFLOW %u, DATA_UE logged first and STATE_PARITY counted as overflow "
           "expected",
           c.name, status, overflow);
  } else {
    expect_state_parity_log(env, a);
  }
  if (Log::get().stopped()) return;

  // A new transaction that hits B, in A's set, meets no error
  env.do_tx(1, OP_TXBEGIN);
  const uint64_t b_from = env.cycle();
  env.do_load(1, b);
  OpP commit = env.do_tx(1, OP_TXEND);
  EXPECT(env, commit->tx_rsp.status == TX_OK && watch.reads(line_of(b), b_from) == 0,
         "%s: a transaction of thread 1 that read resident B in A's set after the upset ended with status %d cause "
         "%s after %d reads of B, a commit with no read expected",
         c.name, commit->tx_rsp.status, cause_name(commit->tx_rsp.cause), watch.reads(line_of(b), b_from));

  // Memory holds A poisoned only when the L1 owned A and sent it poisoned.
  // A sharer's WB_FULL is discarded by the home node.
  const bool poisoned = c.taken_valid && c.start != kShared;
  const LineData& memory = env.home.memory(line);
  EXPECT(env, memory.poison == (poisoned ? 0xff : 0), "%s: memory of A has poison mask 0x%02x, 0x%02x expected",
         c.name, memory.poison, poisoned ? 0xff : 0);

  // Later loads of A. A line that left or was taken as invalid misses, and
  // the line refetched after the uncorrectable word hits.
  const uint64_t later = env.cycle();
  for (uint64_t offset : {uint64_t(0), uint64_t(8), uint64_t(16)}) {
    const uint64_t want = env.serial.committed(a + offset);
    OpP load = env.do_load(1, a + offset);
    if (poisoned)
      EXPECT(env, load->ld_rsp.status == LD_POISON,
             "%s: load of 0x%llx after the flush returned %s 0x%llx, LD_POISON expected", c.name,
             (unsigned long long)(a + offset), status_name(load->ld_rsp.status),
             (unsigned long long)load->ld_rsp.data);
    else
      EXPECT(env, load->ld_rsp.status == LD_OK && load->ld_rsp.data == want,
             "%s: load of 0x%llx after the upset returned %s 0x%llx, LD_OK 0x%llx expected", c.name,
             (unsigned long long)(a + offset), status_name(load->ld_rsp.status),
             (unsigned long long)load->ld_rsp.data, (unsigned long long)want);
  }
  const int reads = watch.reads(line, later);
  if (c.carrier == kUeInvalidate)
    EXPECT(env, reads == 0, "%s: the refetched A was read %d more times, so the refetch install was not kept",
           c.name, reads);
  else
    EXPECT(env, reads == 1, "%s: the loads after the upset sent %d requests for A, one read expected", c.name, reads);
  env.wait_idle(10000);
  Counts last;
  last.take(env);
  EXPECT(env, last.parity == after.parity && last.abort[0] == after.abort[0] && last.abort[1] == after.abort[1],
         "%s: the accesses after the upset added STATE_PARITY %u and TXS_PARITY aborts %u and %u, none expected",
         c.name, last.parity - after.parity, last.abort[0] - after.abort[0], last.abort[1] - after.abort[1]);
  printf("%s: %s A, flip of bit %d by the %s, %zu writebacks, %d reads after the upset\n", c.name,
         kStartName[c.start], c.bit, kCarrierName[c.carrier], writebacks, reads);
}

}  // namespace

// =============================================================================
// Modified line, flip at a tracked load
// =============================================================================
// Thread 0 has stored to A, so A is modified. Both threads are in a
// transaction on lines of other sets when thread 0's tracked load of A writes
// its R0 update with one bit flipped. At least two of the valid, dirty and
// exclusive bits stay set, so A is taken as valid (section 9.2 of the
// interface specification). STATE_PARITY must be logged with A's set and
// address, both threads must abort with TXS_PARITY, A must leave once as a
// WB_FULL with every word poisoned, and later loads of A return LD_POISON
// (section 9.3).
STV_TEST(inject_state_vote_modified_dirty) { vote(env, {"modified_dirty", kModified, kTrackedLoad, kBitDirty, true}); }
STV_TEST(inject_state_vote_modified_exclusive) {
  vote(env, {"modified_exclusive", kModified, kTrackedLoad, kBitExclusive, true});
}
STV_TEST(inject_state_vote_modified_valid) { vote(env, {"modified_valid", kModified, kTrackedLoad, kBitValid, true}); }
STV_TEST(inject_state_vote_modified_r0) { vote(env, {"modified_r0", kModified, kTrackedLoad, kBitR0, true}); }

// =============================================================================
// Exclusive clean line, flip at a tracked load
// =============================================================================
// A is exclusive and clean after a plain load. A flip of the valid or the
// exclusive bit leaves one of the three bits set, so A is taken as invalid.
// Nothing may be written back, STATE_PARITY is logged and both threads abort
// with TXS_PARITY, and a later load misses and returns memory's value. A flip
// of the dirty bit, of R0 or of the parity bit leaves two or three set, so A
// is taken as valid and leaves as a poisoned WB_FULL.
STV_TEST(inject_state_vote_exclusive_valid) {
  vote(env, {"exclusive_valid", kExclusive, kTrackedLoad, kBitValid, false});
}
STV_TEST(inject_state_vote_exclusive_exclusive) {
  vote(env, {"exclusive_exclusive", kExclusive, kTrackedLoad, kBitExclusive, false});
}
STV_TEST(inject_state_vote_exclusive_dirty) {
  vote(env, {"exclusive_dirty", kExclusive, kTrackedLoad, kBitDirty, true});
}
STV_TEST(inject_state_vote_exclusive_r0) { vote(env, {"exclusive_r0", kExclusive, kTrackedLoad, kBitR0, true}); }
STV_TEST(inject_state_vote_exclusive_parity) {
  vote(env, {"exclusive_parity", kExclusive, kTrackedLoad, kBitParity, true});
}

// =============================================================================
// Shared line, flip at a tracked load
// =============================================================================
// A is made shared by a SNP_SHARED from the home node, so only its valid bit
// is set. A flip of the parity bit or the valid bit leaves it taken as
// invalid, with no writeback. A flip of the dirty bit sets two of the three,
// so A is taken as valid and leaves as a poisoned WB_FULL, which the home
// node discards because the L1 is only a sharer (rule 5 of section 7.5), and
// a later load returns memory's value.
STV_TEST(inject_state_vote_shared_parity) { vote(env, {"shared_parity", kShared, kTrackedLoad, kBitParity, false}); }
STV_TEST(inject_state_vote_shared_valid) { vote(env, {"shared_valid", kShared, kTrackedLoad, kBitValid, false}); }
STV_TEST(inject_state_vote_shared_dirty) { vote(env, {"shared_dirty", kShared, kTrackedLoad, kBitDirty, true}); }

// =============================================================================
// Invalidating write
// =============================================================================
// The flip lands on a write that leaves A invalid or shared: the invalidate
// of a SNP_INV of modified or exclusive A, the downgrade of a SNP_SHARED of
// modified A, or the invalidate of clean A by a plain load that finds an
// uncorrectable word. At most one of the three bits is set afterwards, so A
// is taken as invalid. The snoop must answer with the data read before its
// write, nothing of A may be written back, STATE_PARITY is logged and both
// threads abort with TXS_PARITY. A rollback flash would invalidate a written
// line too, but a flash takes no injection (section 9.6).
STV_TEST(inject_state_vote_snoop_inv_modified) {
  vote(env, {"snoop_inv_modified", kModified, kSnoopInv, kBitValid, false});
}
STV_TEST(inject_state_vote_snoop_inv_modified_dirty) {
  vote(env, {"snoop_inv_modified_dirty", kModified, kSnoopInv, kBitDirty, false});
}
STV_TEST(inject_state_vote_snoop_inv_exclusive) {
  vote(env, {"snoop_inv_exclusive", kExclusive, kSnoopInv, kBitValid, false});
}
STV_TEST(inject_state_vote_snoop_shared_modified) {
  vote(env, {"snoop_shared_modified", kModified, kSnoopShared, kBitValid, false});
}
STV_TEST(inject_state_vote_ue_invalidate) {
  vote(env, {"ue_invalidate", kExclusive, kUeInvalidate, kBitValid, false});
}
