// =============================================================================
// ras_interlock.cpp : scrubber interlock and whole-line read bank steal tests
// =============================================================================
#include <algorithm>
#include <vector>

#include "case_tools.h"
#include "env.h"
#include "inject.h"
#include "regs.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80070000ull;
constexpr uint64_t kSetStride = uint64_t(kLineBytes);

// A clean, exclusive line whose word 0 holds a double-bit error. The scrubber
// is stopped first, and the flips land in the install of the fill.
bool clean_line_with_error(Env& env, uint64_t line) {
  env.ref.provoked.ecc = true;
  env.apb_write(reg::kCtrl, 0);
  env.apb_write(reg::kErrStatus, 1);
  // One data bit and one check bit, so the syndrome never reads as poison
  if (!arm(env, reg::kInjData, 3, 5, 66)) return false;
  OpP fill = env.do_load(0, line + 8);
  if (!injected(env)) return false;
  EXPECT(env, fill->ld_rsp.status == LD_OK, "fill load of word 1 returned %s", status_name(fill->ld_rsp.status));
  env.wait_idle();
  return !Log::get().stopped();
}

// Scrub every line at the shortest interval, until DATA_UE has risen
bool scrub_until_error(Env& env, uint32_t ue0, uint64_t limit) {
  env.apb_write(reg::kScrubInterval, 1);
  env.apb_write(reg::kCtrl, 1);
  uint64_t end = env.cycle() + limit;
  while (env.cycle() < end && !Log::get().stopped()) {
    if (read(env, reg::cnt_err(reg::kDataUe)) != ue0) return true;
    env.run(16);
  }
  STV_FAIL(env.cycle(), "the scrubber did not report the double-bit error within %llu cycles",
           (unsigned long long)limit);
  return false;
}

void check_log(Env& env, uint64_t line) {
  uint32_t status = read(env, reg::kErrStatus);
  uint64_t addr = err_addr(env);
  EXPECT(env, (status & 1) && ((status >> 4) & 15) == uint32_t(reg::kDataUe) && ((status >> 8) & 7) == 2 &&
                  (status & 4) && addr == line,
         "ERR_STATUS 0x%08x ERR_ADDR 0x%llx, DATA_UE in unit DATA at 0x%llx expected", status,
         (unsigned long long)addr, (unsigned long long)line);
}

}  // namespace

// =============================================================================
// Scrubber interlock
// =============================================================================
// The scrubber finds a double-bit error in a clean line while port 0 loads
// another word of the line in every cycle. The line is invalidated under its
// lock, so some of those loads return LD_REPLAY, the error is counted and
// logged once with its word address, and the word is fetched again.
STV_TEST(scrub_invalidate_load_replay) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  const uint64_t line = kBase + 5 * kSetStride;
  if (!clean_line_with_error(env, line)) return;
  uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));

  // Replays before the line is fetched again come from the lock, and later
  // ones may come from a full MSHR target list
  bool hammer = true;
  uint64_t refetch = 0;
  std::vector<uint64_t> replay_cycles;
  auto chained = env.core.on_load_rsp;
  env.core.on_load_rsp = [&](uint64_t c, const OpP& op) {
    chained(c, op);
    if (op->ld_rsp.status == LD_REPLAY && line_of(op->ld.addr) == line_of(line)) replay_cycles.push_back(c);
  };
  env.per_cycle = [&](uint64_t c) {
    if (hammer && env.core.queued(1) < 2) env.core.load(1, line + 8, SIZE_8, 0);
    if (!refetch && env.out_.req_valid && env.out_.req.line == line_of(line)) refetch = c;
  };
  bool found = scrub_until_error(env, ue0, 40000);
  env.run(64);
  hammer = false;
  env.per_cycle = nullptr;
  env.core.on_load_rsp = chained;
  env.apb_write(reg::kCtrl, 0);
  env.wait_idle();
  if (!found) return;

  uint32_t ue1 = read(env, reg::cnt_err(reg::kDataUe));
  uint64_t replays = 0;
  for (uint64_t c : replay_cycles) replays += !refetch || c <= refetch;
  printf("scrub_invalidate_load_replay: %llu loads of word 1 replayed before the line was fetched again\n",
         (unsigned long long)replays);
  EXPECT(env, ue1 == ue0 + 1, "CNT_ERR_DATA_UE rose by %u, 1 expected", ue1 - ue0);
  check_log(env, line);
  EXPECT(env, replays >= 1, "no load of the line returned LD_REPLAY while the scrubber invalidated it");

  // The clean line was invalidated, so word 0 comes back from memory
  if (Log::get().stopped()) return;
  OpP l = env.do_load(0, line);
  EXPECT(env, l->ld_rsp.status == LD_OK, "load of the scrubbed word returned %s", status_name(l->ld_rsp.status));
  uint32_t ue2 = read(env, reg::cnt_err(reg::kDataUe));
  EXPECT(env, ue2 == ue1, "CNT_ERR_DATA_UE rose by %u when the refetched word was loaded", ue2 - ue1);
}

// A store to the line is sent as soon as a load of it replays, so that it
// meets the scrubber's lock. The store parks, is performed after the line
// changed, and its data is never lost.
STV_TEST(scrub_invalidate_store_parks) {
  bring_up(env);
  Injector inj(env);
  if (!inj.probe()) return;
  const uint64_t line = kBase + 9 * kSetStride;
  const uint64_t value = 0x5c5c000000000001ull;
  if (!clean_line_with_error(env, line)) return;
  uint32_t ue0 = read(env, reg::cnt_err(reg::kDataUe));

  bool hammer = true;
  OpP store;
  auto chained = env.core.on_load_rsp;
  env.core.on_load_rsp = [&](uint64_t c, const OpP& op) {
    chained(c, op);
    if (!store && op->ld_rsp.status == LD_REPLAY && line_of(op->ld.addr) == line_of(line))
      store = env.core.store(0, line + 8, value);
  };
  env.per_cycle = [&](uint64_t) {
    if (hammer && env.core.queued(1) < 2) env.core.load(1, line + 8, SIZE_8, 1);
  };
  bool found = scrub_until_error(env, ue0, 40000);
  env.run(64);
  hammer = false;
  env.per_cycle = nullptr;
  env.core.on_load_rsp = chained;
  env.apb_write(reg::kCtrl, 0);
  env.wait_idle();
  if (!found) return;

  uint32_t ue1 = read(env, reg::cnt_err(reg::kDataUe));
  EXPECT(env, ue1 == ue0 + 1, "CNT_ERR_DATA_UE rose by %u, 1 expected", ue1 - ue0);
  check_log(env, line);
  EXPECT(env, store != nullptr, "no load of the line replayed, so the store was never sent into the lock");
  if (Log::get().stopped() || !store) return;
  EXPECT(env, store->accepted, "the store racing the scrubber was not accepted");
  OpP l = env.do_load(1, line + 8);
  EXPECT(env, l->ld_rsp.status == LD_OK && l->ld_rsp.data == value,
         "load after the scrub returned %s 0x%llx, the store's 0x%llx expected", status_name(l->ld_rsp.status),
         (unsigned long long)l->ld_rsp.data, (unsigned long long)value);
}

// =============================================================================
// Whole-line read under loads on its banks
// =============================================================================
// Both load ports read word 3 of another line of the same bank half in every
// cycle, so bank 3 of that half is never free, while a snoop needs the data
// of a dirty line. The snoop is answered within 16 cycles of its answer time
// without the loads, and the loads on the taken bank return LD_REPLAY.
STV_TEST(line_read_bank_steal) {
  bring_up(env);
  const uint64_t line = kBase + 0x1000;
  const uint64_t other = line + 2 * kSetStride;
  const uint64_t hot = other + 3 * 8;

  auto answer_time = [&](bool loads, uint64_t* replays) -> uint64_t {
    env.do_store(0, line + 3 * 8, 0x3333000000000000ull | env.cycle());
    for (int t = 0; t < 2; ++t) {
      env.do_tx(t, OP_TXBEGIN);
      env.do_tx(t, OP_TXEND);
    }
    env.do_load(1, hot);
    env.wait_idle();
    uint64_t sent = 0;
    uint64_t answered = 0;
    uint64_t replayed0 = env.core.loads_replayed;
    bool hammer = loads;
    env.per_cycle = [&](uint64_t c) {
      for (int t = 0; t < 2; ++t)
        if (hammer && env.core.queued(t) < 2) env.core.load(t, hot, SIZE_8, t);
      if (!sent && env.in_.snp_valid && env.in_.snp.line == line_of(line)) sent = c;
      if (sent && !answered && env.out_.srsp_valid) answered = c;
    };
    env.run(32);
    env.home.send_snoop_to_l1(SNP_SHARED, line_of(line), env.cycle());
    env.run_until([&] { return answered != 0; }, 2000, "the snoop answer");
    env.run(32);
    hammer = false;
    env.per_cycle = nullptr;
    env.wait_idle();
    if (replays) *replays = env.core.loads_replayed - replayed0;
    return answered && sent ? answered - sent : ~uint64_t(0);
  };

  uint64_t quiet = answer_time(false, nullptr);
  if (Log::get().stopped()) return;
  uint64_t replays = 0;
  uint64_t loaded = answer_time(true, &replays);
  printf("line_read_bank_steal: snoop answered %llu cycles after acceptance without loads, %llu with two loads per "
         "cycle on its bank, %llu loads replayed\n",
         (unsigned long long)quiet, (unsigned long long)loaded, (unsigned long long)replays);
  EXPECT(env, loaded != ~uint64_t(0), "the snoop needing the loaded bank was never answered");
  EXPECT(env, loaded <= quiet + 16, "the snoop was answered %llu cycles later with loads on its bank, 16 at most",
         (unsigned long long)(loaded - quiet));
  EXPECT(env, replays >= 1, "no load returned LD_REPLAY, so the bank was not taken from the loads");
}
