// =============================================================================
// inject_state_valid_bit.cpp : state-word upsets of the valid bit
// =============================================================================
#include <cstdio>

#include "copy_steps.h"
#include "inject.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase       = 0x80f60000ull;
constexpr uint64_t kUpsetLine  = kBase + 0x1040;  // set 65
constexpr uint64_t kReadLine   = kBase + 0x2480;  // set 18, thread 1's read set
constexpr int      kValidBit   = 7;
constexpr uint64_t kAbortBound = 200;
constexpr uint64_t kFlushBound = 2000;

enum Upset { kTrackedLoad, kFirstStore };

// Counters read around the upset
struct Counts {
  uint32_t parity = 0;
  uint32_t abort[2] = {0, 0};

  void take(Env& env) {
    parity = read(env, reg::cnt_err(reg::kStateParity));
    for (int t = 0; t < 2; ++t) abort[t] = read(env, reg::cnt_abort(t, CAUSE_TXS_PARITY));
  }
};

void valid_bit_upset(Env& env, Upset upset) {
  const char* name = upset == kTrackedLoad ? "tracked load" : "first store";
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  PortWatch watch(env);
  WritebackLog log(env, watch);
  const uint64_t a = kUpsetLine;

  // A modified, or exclusive and clean
  if (upset == kTrackedLoad) {
    env.do_store(0, a + 8, 0x5100000000000001ull);
    env.do_tx(0, OP_TXSTAT);
  } else {
    env.do_load(0, a);
  }
  env.wait_idle();

  // Both threads in a transaction. Thread 0's store must be plain, so it is
  // made while the transaction is suspended.
  env.do_tx(1, OP_TXBEGIN);
  env.do_load(1, kReadLine);
  env.do_tx(0, OP_TXBEGIN);
  if (upset == kFirstStore) env.do_tx(0, OP_TXSUSPEND);
  env.apb_write(reg::kErrStatus, 1);
  Counts before;
  before.take(env);

  // The single-line state write that carries the flip
  const uint64_t from = env.cycle();
  if (!arm(env, reg::kInjState, 1, kValidBit, kValidBit)) return;
  if (upset == kTrackedLoad)
    env.do_load(0, a);
  else
    env.do_store(0, a + 16, 0x5200000000000002ull);
  if (!injected(env)) return;
  if (upset == kFirstStore)
    EXPECT(env, watch.reads(line_of(a), from) == 0,
           "first store: the store to A sent %d requests for the line, so A was not exclusive",
           watch.reads(line_of(a), from));

  // Both threads abort with TXS_PARITY
  env.run_until([&] { return env.ref.thread(0).doomed && env.ref.thread(1).doomed; }, kAbortBound,
                "both threads to abort with TXS_PARITY");
  for (int t = 0; t < 2; ++t) {
    OpP end = env.do_tx(t, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_ABORTED && end->tx_rsp.depth == 0 && end->tx_rsp.cause == CAUSE_TXS_PARITY,
           "%s: thread %d TXEND returned status %d depth %d cause %s, ABORTED at depth 0 with TXS_PARITY expected",
           name, t, end->tx_rsp.status, end->tx_rsp.depth, cause_name(end->tx_rsp.cause));
  }
  Counts after;
  after.take(env);
  EXPECT(env, after.parity == before.parity + 1 && after.abort[0] == before.abort[0] + 1 &&
                  after.abort[1] == before.abort[1] + 1,
         "%s: STATE_PARITY +%u, TXS_PARITY aborts +%u and +%u, 1, 1 and 1 expected", name,
         after.parity - before.parity, after.abort[0] - before.abort[0], after.abort[1] - before.abort[1]);
  expect_state_parity_log(env, a);

  // A leaves once as a poisoned WB_FULL. Its words carry no data that can be
  // checked, the store's included, because every word is poisoned.
  const uint64_t line = line_of(a);
  auto flushed = [&] {
    const WritebackLog::Entry* full = log.first(REQ_WB_FULL, line, from);
    return full && full->beats == 2;
  };
  for (uint64_t waited = 0; waited < kFlushBound && !flushed() && !Log::get().stopped(); ++waited) env.tick();
  const WritebackLog::Entry* full = log.first(REQ_WB_FULL, line, from);
  EXPECT(env, full && full->beats == 2 && full->data.poison == 0xff && log.of(line, from).size() == 1,
         "%s: within %llu cycles A left in %zu writebacks, the WB_FULL with poison mask 0x%02x, one WB_FULL with "
         "every word poisoned expected",
         name, (unsigned long long)kFlushBound, log.of(line, from).size(), full ? full->data.poison : 0);
  env.wait_idle(10000);
  EXPECT(env, env.home.memory(line).poison == 0xff, "%s: memory of A has poison mask 0x%02x, 0xff expected", name,
         env.home.memory(line).poison);
  if (Log::get().stopped()) return;

  // The home node then holds A poisoned
  for (uint64_t offset : {uint64_t(0), uint64_t(8), uint64_t(16)}) {
    OpP load = env.do_load(1, a + offset);
    EXPECT(env, load->ld_rsp.status == LD_POISON,
           "%s: load of 0x%llx after the flush returned %s 0x%llx after %d reads of A, LD_POISON expected", name,
           (unsigned long long)(a + offset), status_name(load->ld_rsp.status), (unsigned long long)load->ld_rsp.data,
           watch.reads(line, from));
  }
  env.wait_idle(10000);
}

}  // namespace

// =============================================================================
// Valid bit flipped by a single-line state write
// =============================================================================
// Both threads are in a transaction, and a state-word flip of the valid bit
// (position 7) is armed on line A. The next single-line state write of A is
// the R0 update of thread 0's tracked load of modified A, or the dirty update
// of the first plain store to exclusive clean A, made by thread 0 while its
// transaction is suspended. The write itself keeps A valid, so the exception
// of section 9.2 of the interface specification for an upset that came with
// an invalidating write does not apply.
//
// STATE_PARITY must be logged with A's set and address and both threads must
// abort with TXS_PARITY. A must leave once as a WB_FULL with every word
// poisoned, and memory then holds it poisoned, so a later load of A returns
// LD_POISON (sections 9.2 and 9.3).
STV_TEST(inject_state_valid_bit_tracked_load) { valid_bit_upset(env, kTrackedLoad); }
STV_TEST(inject_state_valid_bit_first_store) { valid_bit_upset(env, kFirstStore); }
