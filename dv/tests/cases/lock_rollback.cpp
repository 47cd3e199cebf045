// =============================================================================
// lock_rollback.cpp : Rollback around a transactional store's bank write
// =============================================================================
#include <map>

#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80b80000ull;
constexpr int kWord = 3;

enum AbortKind { ABORT_TXABORT, ABORT_SNOOP };

const char* kind_name(int kind) { return kind == ABORT_TXABORT ? "TXABORT" : "snoop"; }

}  // namespace

// Thread 1 fills a set with 8 clean exclusive lines, L among them, and a
// miss of a ninth line M of the set waits with its data held at the home
// node. Thread 0 begins a transaction and stores to L, whole words or four
// bytes of each, which the buffer reads and merges before its write. The
// transaction is aborted 1 to 13 cycles after its first store is
// presented, so that the rollback flash falls before, in and after the
// cycles in which the store data buffer issues the bank writes of L. A
// TXABORT follows a single store to L. A snoop aborts the transaction
// through a line K that it stored first, so that the stores to all 8 words
// of L behind it are not held by the snoop's interlock. In half of the
// rounds thread 1 loads from the bank of L's word 3 on both ports over
// those cycles, so that its access is posted. M's data is let go 0 to 6
// cycles before the abort, so that its install asks for a victim way around
// the flash and takes L's invalidated way. Every word of L must read its
// value from before the transaction when the transaction aborted and the
// stored bytes when it committed, which an early snoop allows. M and the
// other lines must match the reference model, also in the data that the
// home node receives when every line is snooped out.
STV_TEST(lock_rollback_store_write) {
  bring_up(env);
  env.home.config().latency_min = 4;
  env.home.config().latency_max = 4;
  std::map<long long, int> flash_offsets;
  std::map<long long, int> fill_offsets;
  int aborted_rounds = 0;

  int round = 0;
  for (int kind = ABORT_TXABORT; kind <= ABORT_SNOOP && !Log::get().stopped(); ++kind) {
    for (int shape = 0; shape < 4 && !Log::get().stopped(); ++shape) {
      const bool posted = shape & 1;
      const uint8_t mask = (shape & 2) ? 0x3c : 0xff;
      uint64_t bytes = 0;
      for (int b = 0; b < 8; ++b)
        if (mask & (1u << b)) bytes |= uint64_t(0xff) << (8 * b);
      for (int s = 1; s <= 13 && !Log::get().stopped(); ++s) {
        for (int e = 0; e <= 6 && !Log::get().stopped(); e += 3) {
          const int set = (4 * round) % kSets;
          const uint64_t region = kBase + kSetStride * uint64_t(16 * (1 + 4 * round / kSets));
          const uint64_t l = region + kLineBytes * uint64_t(set);
          auto way_line = [&](int k) { return l + kSetStride * uint64_t(k); };
          const uint64_t m = way_line(kWays);
          const uint64_t k_line = region + kLineBytes * uint64_t(set + 1) + kSetStride * uint64_t(kWays + 1);
          const uint64_t z = region + kLineBytes * uint64_t(set + 2) + kSetStride * uint64_t(kWays + 1);
          const int first_word = kind == ABORT_TXABORT ? kWord : 0;
          const int last_word = kind == ABORT_TXABORT ? kWord : 7;
          ++round;

          // Set full of clean lines, L last, K and the line on word 3's bank
          for (int k = 1; k < kWays; ++k) env.do_load(1, way_line(k));
          uint64_t before[8];
          for (int w = 0; w < 8; ++w) before[w] = env.do_load(1, l + 8 * uint64_t(w))->ld_rsp.data;
          if (kind == ABORT_SNOOP) env.do_load(1, k_line);
          if (posted) env.do_load(1, z + 8 * uint64_t(kWord));
          env.wait_idle();

          // Miss of M held at the home node
          int fill_id = -1;
          bool hold = true;
          env.home.answer_rule = [&](int id, int op, bool repeat) {
            if (repeat || !hold || op != REQ_RD_SHARED) return int(ANSWER_SEND);
            fill_id = id;
            hold = false;
            return int(ANSWER_HOLD);
          };
          OpP fill = env.core.load(1, m);
          env.run_until([&] { return fill_id >= 0 && env.home.held_answers(fill_id) == 1; }, 400,
                        "the held fill of M");
          if (fill_id < 0) break;
          env.do_tx(0, OP_TXBEGIN);

          // Stores, abort and release, timed from the first store's presentation
          const uint64_t start = env.cycle();
          auto value_of = [&](int w) { return 0x5bad000000000000ull | (uint64_t(round) << 16) | uint64_t(16 * s + w); };
          OpP first;
          if (kind == ABORT_SNOOP) first = env.core.store(0, k_line, value_of(8));
          for (int w = first_word; w <= last_word; ++w) {
            OpP st = env.core.store(0, l + 8 * uint64_t(w), value_of(w), mask);
            if (!first) first = st;
          }
          OpP abort_op;
          if (kind == ABORT_TXABORT) {
            abort_op = env.core.txop(0, OP_TXABORT);
            abort_op->not_before = start + uint64_t(s);
          } else {
            env.home.send_snoop_to_l1(SNP_INV, line_of(k_line), start + uint64_t(s));
          }
          std::vector<OpP> stream;
          if (posted)
            for (int i = 0; i < 24; ++i)
              stream.push_back(env.core.load(1, z + 8 * uint64_t(kWord), SIZE_8, i & 1));
          const uint64_t release = start + uint64_t(s > e ? s - e : 0);
          uint64_t note = 0;
          env.per_cycle = [&](uint64_t c) {
            if (env.out_.abort_valid[0] && !note) note = c;
          };
          env.run_until([&] { return env.cycle() >= release; }, 40, "the release of M");
          env.home.release_answers(fill_id);
          env.home.answer_rule = nullptr;
          env.run(24);
          env.per_cycle = nullptr;
          env.wait(fill, 4000);
          for (auto& op : stream) env.wait(op, 2000);
          bool aborted = true;
          if (abort_op) {
            env.wait(abort_op, 400);
          } else {
            OpP end = env.do_tx(0, OP_TXEND);
            aborted = end->tx_rsp.status == TX_ABORTED;
          }
          aborted_rounds += aborted;
          env.wait_idle();
          if (note && first->accepted) ++flash_offsets[(long long)note - (long long)first->accept_cycle];
          if (note && fill->done) ++fill_offsets[(long long)fill->done_cycle - (long long)note];

          // L back to its values before the transaction, unless it committed
          for (int w = 0; w < 8; ++w) {
            const bool stored = !aborted && w >= first_word && w <= last_word;
            const uint64_t want = stored ? (before[w] & ~bytes) | (value_of(w) & bytes) : before[w];
            OpP after = env.do_load(1, l + 8 * uint64_t(w));
            EXPECT(env, after->done && after->ld_rsp.status == LD_OK && after->ld_rsp.data == want,
                   "%s %d cycles after the first %s store%s, fill %d ahead: L word %d read %s 0x%llx, 0x%llx "
                   "expected (%s)", kind_name(kind), s, mask == 0xff ? "full" : "partial",
                   posted ? " (posted)" : "", e, w, status_name(after->ld_rsp.status),
                   (unsigned long long)after->ld_rsp.data, (unsigned long long)want,
                   aborted ? "aborted" : "committed");
          }
          EXPECT(env, fill->done && fill->ld_rsp.status == LD_OK, "%s %d cycles after the store: load of M returned %s",
                 kind_name(kind), s, status_name(fill->ld_rsp.status));

          // Every line read back, then snooped out to the home node
          std::vector<uint64_t> lines;
          for (int k = 1; k <= kWays; ++k) lines.push_back(way_line(k));
          lines.push_back(l);
          if (kind == ABORT_SNOOP) lines.push_back(k_line);
          for (uint64_t a : lines) {
            OpP ld = env.do_load(0, a + 8 * uint64_t(kWord));
            EXPECT(env, ld->done && ld->ld_rsp.status == LD_OK,
                   "%s %d cycles after the store: load of 0x%llx returned %s", kind_name(kind), s,
                   (unsigned long long)a, status_name(ld->ld_rsp.status));
          }
          for (uint64_t a : lines) env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle() + 1);
          env.run(20);
          env.wait_idle();
        }
      }
    }
  }
  printf("lock_rollback_store_write: %d rounds, %d aborted, abort note minus first store's acceptance met:", round,
         aborted_rounds);
  for (const auto& kv : flash_offsets) printf(" %lld(%d)", kv.first, kv.second);
  printf("\nlock_rollback_store_write: fill of M done minus abort note met:");
  for (const auto& kv : fill_offsets) printf(" %lld(%d)", kv.first, kv.second);
  printf("\n");
  EXPECT(env, flash_offsets.size() >= 8, "only %zu abort offsets were met", flash_offsets.size());
}
