// =============================================================================
// snoop_set_upset.cpp : snoop of a line whose set has a failing state word
// =============================================================================
#include <cstdio>
#include <map>

#include "copy_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80e00000ull;
constexpr int kFirstOffset = -6;
constexpr int kLastOffset = 10;

uint32_t err_class(uint32_t status) { return (status >> 4) & 15; }

}  // namespace

// =============================================================================
// Upset on another way of the snooped set
// =============================================================================
// Line X and dirty line Y share a set. Thread 0 reads X in a transaction with
// a parity flip armed, so X's state word fails, and a snoop of Y is swept
// from 6 cycles before that load to 10 after it, so that the snoop's lookups
// meet the cycle in which X fails. Y has no state-word error, so its answer
// must carry its data unpoisoned, and only X may leave poisoned. Memory must
// end with Y's committed data and X poisoned.
STV_TEST(snoop_set_upset) {
  bring_up(env);
  PortWatch watch(env);
  env.ref.provoked.parity = true;
  env.ref.provoked.poison = true;
  std::map<int, uint64_t> snoop_line;
  std::map<uint64_t, uint8_t> snoop_poison;
  watch.each_cycle = [&](uint64_t) {
    const DutInputs& in = env.in_;
    const DutOutputs& out = env.out_;
    if (in.snp_valid) {
      snoop_line[in.snp.id] = in.snp.line;
      snoop_poison[in.snp.line] = 0;
    }
    if (out.wdat_valid && out.wdat.snoop && snoop_line.count(out.wdat.id))
      snoop_poison[snoop_line[out.wdat.id]] |= uint8_t((out.wdat.data.poison & 0xf) << (4 * out.wdat.beat));
  };
  int round = 0;
  int with_data = 0;
  int x_marked = 0;

  for (int op : {SNP_SHARED, SNP_INV}) {
    for (int offset = kFirstOffset; offset <= kLastOffset && !Log::get().stopped(); ++offset) {
      const uint64_t set_base = kBase + kLineBytes * uint64_t(1 + round % 100);
      const uint64_t x = set_base + kWayStride * uint64_t(2 * (round / 100));
      const uint64_t y = x + kWayStride;
      const uint64_t tag = uint64_t(round) << 8;
      env.do_load(0, x);
      env.do_store(0, y, 0x3300000000000000ull | tag);
      env.do_tx(0, OP_TXSTAT);
      env.wait_idle();
      const uint64_t want = env.serial.committed(y);
      env.apb_write(reg::kErrStatus, 1);
      const uint32_t parity0 = read(env, reg::cnt_err(reg::kStateParity));

      // The flipped R0 write of X and the snoop of Y
      env.do_tx(0, OP_TXBEGIN);
      if (!arm(env, reg::kInjState, 1, 8, 8)) return;
      const uint64_t start = env.cycle() + 8;
      OpP load = env.core.load(0, x, SIZE_8, 0);
      load->not_before = start;
      env.home.send_snoop_to_l1(op, line_of(y), uint64_t(int64_t(start) + offset));
      env.wait(load, 400);
      env.run_until([&] { return watch.snoop(line_of(y)).answered != 0; }, 400, "the answer to the snoop of Y");
      env.run(20);
      OpP close = env.core.txop(0, env.ref.thread(0).doomed ? OP_TXABORT : OP_TXEND);
      env.wait(close, 400);
      env.wait_idle(10000);
      const bool flipped = !(read(env, reg::kInjCtrl) & reg::kInjArm);
      env.apb_write(reg::kInjCtrl, 0);
      const uint32_t parity1 = read(env, reg::cnt_err(reg::kStateParity));
      const uint32_t status = read(env, reg::kErrStatus);
      const uint64_t logged = err_addr(env);

      const PortWatch::Snoop& answer = watch.snoop(line_of(y));
      const uint8_t poison = snoop_poison[line_of(y)];
      const bool marked_x = parity1 > parity0 && logged == x && err_class(status) == uint32_t(reg::kStateParity);
      with_data += answer.answer == SRSP_ACK_DATA;
      x_marked += marked_x;
      printf("snoop_set_upset: round %2d %s offset %3d: load of X %llu, snoop of Y %llu answered %llu with %d "
             "(poison 0x%02x), %s\n",
             round, op == SNP_INV ? "SNP_INV" : "SNP_SHARED", offset, (unsigned long long)load->accept_cycle,
             (unsigned long long)answer.sent, (unsigned long long)answer.answered, answer.answer, poison,
             marked_x ? "X marked" : flipped ? "flip elsewhere" : "not flipped");
      EXPECT(env, logged != y || parity1 == parity0,
             "round %d (offset %d): Y was logged with STATE_PARITY, but the flip went into X", round, offset);
      EXPECT(env, answer.answer != SRSP_ACK_DATA || poison == 0,
             "round %d (%s, offset %d): Y, with no state-word error, was answered with poison mask 0x%02x", round,
             op == SNP_INV ? "SNP_INV" : "SNP_SHARED", offset, poison);
      EXPECT(env, answer.answer != SRSP_ACK_DATA || answer.data.word[0] == want,
             "round %d (offset %d): the snoop data of Y carried 0x%llx, 0x%llx committed", round, offset,
             (unsigned long long)answer.data.word[0], (unsigned long long)want);

      // Y snooped out holds its committed data in memory
      env.home.send_snoop_to_l1(SNP_INV, line_of(y), env.cycle());
      env.wait_idle(10000);
      const LineData& held = env.home.memory(line_of(y));
      EXPECT(env, held.poison == 0 && held.word[0] == want,
             "round %d (offset %d): memory of Y holds 0x%llx with poison mask 0x%02x, 0x%llx expected", round, offset,
             (unsigned long long)held.word[0], held.poison, (unsigned long long)want);
      ++round;
    }
  }

  printf("snoop_set_upset: %d rounds, X marked in %d, Y answered with data in %d\n", round, x_marked, with_data);
  EXPECT(env, x_marked > 0, "no round marked X");
  EXPECT(env, with_data > 0, "no snoop of Y was answered with data");
}
