// =============================================================================
// race_escalated_commit.cpp : snoops swept across an escalated commit
// =============================================================================
#include "race_steps.h"
#include "token_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x81400000ull;
constexpr uint64_t kTimeout = 0x1000;

}  // namespace

// Thread 0 runs an escalated transaction that has written word 0 of line A
// and read line B when an SNP_INV of A or of B is accepted from 12 cycles
// before to 12 cycles after its TXEND. A snoop decided before the commit is
// answered SRSP_RETRY and changes nothing, and one decided from the commit
// on finds no conflict (section 8, a snoop and the end of the escalated
// transaction). TXEND must return OK in every round, snoop data must be the
// committed word, and memory must match the serial image.
STV_TEST(race_escalated_commit) {
  token_bring_up(env, kTimeout);
  PortWatch watch(env);
  Tally tally;
  const uint64_t token_line = kBase + 0x80000;
  int index = 0;
  for (bool written : {true, false})
    for (int offset = -kRaceReach; offset <= kRaceReach && !Log::get().stopped(); ++offset, ++index) {
      const uint64_t a = kBase + 2 * kLineBytes * uint64_t(index);
      const uint64_t b = a + kLineBytes;
      const uint64_t snooped = written ? a : b;
      const uint64_t value = 0xe5ca000000000000ull | (uint64_t(index) << 8);
      env.do_load(1, a);
      env.do_load(1, b);
      settle(env);

      escalate(env, 0, token_line);
      env.do_store(0, a, value);
      env.do_load(0, b);
      env.do_tx(0, OP_TXSTAT);
      env.wait_idle();

      OpP end;
      uint64_t sent = 0;
      place(
          env, offset, [&] { end = env.core.txop(0, OP_TXEND); },
          [&] {
            sent = env.cycle();
            env.home.send_snoop_to_l1(SNP_INV, line_of(snooped), env.cycle());
          });
      env.run(1);
      const PortWatch::Snoop& s = watch.snoop(line_of(snooped));
      const uint64_t first_sent = s.sent;
      auto answered = [&] {
        return s.answered >= first_sent && s.answer >= 0 && (s.answer != SRSP_ACK_DATA || s.beats == 2);
      };
      env.run_until(answered, 2000, "the snoop answer and its data");
      const int answer = s.answer;
      const LineData data = s.data;
      env.wait(end);
      env.wait_idle();
      const int measured = int(long(sent) - long(end->accept_cycle));
      char what[160];
      snprintf(what, sizeof what, "round %d (SNP_INV of the %s line %d cycles after the escalated TXEND)", index,
               written ? "written" : "read", measured);

      tally.add(measured, answer == SRSP_RETRY ? "SRSP_RETRY" : answer == SRSP_ACK_DATA ? "SRSP_ACK_DATA" : "SRSP_ACK");
      EXPECT(env, end->tx_rsp.status == TX_OK, "%s: TXEND returned %d cause %s, the holder must commit", what,
             end->tx_rsp.status, cause_name(end->tx_rsp.cause));
      if (written)
        EXPECT(env, answer == SRSP_RETRY || (answer == SRSP_ACK_DATA && data.word[0] == value),
               "%s: the snoop was answered %d with word 0x%llx, SRSP_RETRY or the committed 0x%llx expected", what,
               answer, (unsigned long long)data.word[0], (unsigned long long)value);
      else
        EXPECT(env, answer == SRSP_RETRY || answer == SRSP_ACK, "%s: the snoop of a clean read line was answered %d",
               what, answer);
      memory_matches(env, std::vector<uint64_t>{a, b}, 1, what);
    }
  tally.print("race_escalated_commit");
  check_token_free(env, kTimeout);
}
