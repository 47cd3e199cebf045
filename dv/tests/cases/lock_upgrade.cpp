// =============================================================================
// lock_upgrade.cpp : Snoops around the UPGRADE of a shared line
// =============================================================================
#include <map>

#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80a40000ull;

// Port cycles of one round, seen at the L1 inputs and outputs
struct Seen {
  uint64_t grant = 0;
  uint64_t data = 0;
  uint64_t snoop = 0;
  uint64_t ack = 0;
  uint64_t answer = 0;
};

class Watch {
 public:
  Watch(Env& env, uint64_t line, uint64_t snooped) : env_(env), line_(line), snooped_(snooped) {
    env.per_cycle = [this](uint64_t c) { sample(c); };
  }
  ~Watch() { env_.per_cycle = nullptr; }

  void sample(uint64_t c) {
    const DutInputs& in = env_.in_;
    const DutOutputs& out = env_.out_;
    if (in.rsp_valid && in.rsp.op == RSP_GRANT_E && in.rsp.id == id && !seen.grant) seen.grant = c;
    if (in.rdat_valid && in.rdat.id == id && in.rdat.exclusive && !seen.data) seen.data = c;
    if (in.snp_valid && in.snp.line == snooped_ && !seen.snoop) seen.snoop = c;
    if (out.req_valid && out.req.op == REQ_COMP_ACK && out.req.line == line_ && !seen.ack) seen.ack = c;
    if (out.srsp_valid && seen.snoop && !seen.answer) seen.answer = c;
  }

  int id = -1;
  Seen seen;

 private:
  Env& env_;
  uint64_t line_;
  uint64_t snooped_;
};

const char* snoop_name(int op) { return op == SNP_INV ? "SNP_INV" : "SNP_SHARED"; }

// Offsets met, printed as a compact list
void print_offsets(const char* test, const std::map<long long, int>& met) {
  printf("%s: snoop minus GRANT_E cycles met:", test);
  for (const auto& kv : met) printf(" %lld(%d)", kv.first, kv.second);
  printf("\n");
}

// Every line of the round is read by both threads, and each held line is
// pulled out by an invalidating snoop, so the home node compares its data
void check_lines(Env& env, const std::vector<uint64_t>& lines) {
  for (uint64_t a : lines) {
    for (int t = 0; t < 2; ++t) {
      OpP ld = env.do_load(t, a + 8);
      EXPECT(env, ld->done && ld->ld_rsp.status == LD_OK, "load of 0x%llx by thread %d returned %s",
             (unsigned long long)a, t, status_name(ld->ld_rsp.status));
    }
  }
  for (uint64_t a : lines) env.home.send_snoop_to_l1(SNP_INV, line_of(a), env.cycle() + 1);
  env.run(20);
  env.wait_idle();
}

}  // namespace

// =============================================================================
// Snoop of the upgraded line
// =============================================================================
// Thread 1 reads X shared, and a store of thread 0, plain or inside a
// transaction, sends an UPGRADE, which the fabric holds. The UPGRADE is let
// go in cycle R and reaches the home node 4 cycles later, and a directed
// requester asks for X in R to R + 19, unique (SNP_INV to the L1) or shared
// (SNP_SHARED once the L1 owns X). The early asks are served first, so the
// L1 is invalidated ahead of its UPGRADE and gets the line with data. The
// late ones wait at the home node until the COMP_ACK of the UPGRADE and
// snoop the L1 right behind it. Loads and the snooped data must match the
// reference model, and the store must send at most one request after its
// UPGRADE.
STV_TEST(lock_upgrade_snoop_line) {
  env.home.config().grant_e_alone = false;
  bring_up(env);
  FabricLog log(env);
  env.home.config().latency_min = 8;
  env.home.config().latency_max = 8;
  std::map<long long, int> met;
  int ahead = 0;

  int index = 0;
  for (int op = SNP_SHARED; op <= SNP_INV && !Log::get().stopped(); ++op) {
    for (int tracked = 0; tracked < 2 && !Log::get().stopped(); ++tracked) {
      for (int k = 0; k < 20 && !Log::get().stopped(); ++k) {
        const uint64_t x = kBase + kLineBytes * uint64_t(index++);
        const uint64_t line = line_of(x);
        env.do_load(1, x);
        env.wait_idle();

        Watch watch(env, line, line);
        bool hold = true;
        env.home.hold_request = [&](const FabReq& q) {
          if (!hold || q.op != REQ_UPGRADE || q.line != line) return false;
          watch.id = q.id;
          hold = false;
          return true;
        };
        if (tracked) env.do_tx(0, OP_TXBEGIN);
        const uint64_t from = env.cycle();
        OpP st = env.core.store(0, x + 8, 0x7e57000000000000ull | (uint64_t(op) << 16) | uint64_t(index));
        env.run_until([&] { return watch.id >= 0 && env.home.held_requests(watch.id) == 1; }, 2000,
                      "the held UPGRADE");
        if (watch.id < 0) break;
        const uint64_t release = env.cycle();
        env.home.send_snoop_to_l1(op, line, release + uint64_t(k));
        env.home.release_requests(watch.id);
        env.home.hold_request = nullptr;
        env.wait(st, 4000);
        if (tracked) env.do_tx(0, OP_TXEND);
        env.wait_idle();

        const Seen s = watch.seen;
        if (s.grant && s.snoop) ++met[(long long)s.snoop - (long long)s.grant];
        ahead += s.snoop && !s.grant;
        EXPECT(env, s.grant || s.data, "%s at R+%d: the UPGRADE got neither GRANT_E nor exclusive data",
               snoop_name(op), k);
        EXPECT(env, !(s.snoop && s.snoop < s.grant && op == SNP_INV),
               "%s at R+%d: the L1 was invalidated in cycle %llu and its UPGRADE still got GRANT_E",
               snoop_name(op), k, (unsigned long long)s.snoop);
        const int asked = log.count(REQ_UPGRADE, line, from) + log.count(REQ_RD_UNIQUE, line, from);
        EXPECT(env, st->done, "%s at R+%d (%s store): the store did not complete", snoop_name(op), k,
               tracked ? "tracked" : "plain");
        EXPECT(env, asked >= 1 && asked <= 2, "%s at R+%d (%s store): %d UPGRADE or RD_UNIQUE for the store",
               snoop_name(op), k, tracked ? "tracked" : "plain", asked);
        EXPECT(env, !s.grant || !s.snoop || s.snoop > s.ack,
               "%s at R+%d: the snoop arrived in cycle %llu, between the GRANT_E (%llu) and its COMP_ACK (%llu)",
               snoop_name(op), k, (unsigned long long)s.snoop, (unsigned long long)s.grant,
               (unsigned long long)s.ack);
        check_lines(env, {x});
      }
    }
  }
  print_offsets("lock_upgrade_snoop_line", met);
  printf("lock_upgrade_snoop_line: %d snoops ahead of the UPGRADE, which then got the line with data\n", ahead);
  EXPECT(env, ahead >= 4 && !met.empty(), "%d snoops ahead of the UPGRADE and %zu offsets behind it were met", ahead,
         met.size());
}

// =============================================================================
// Snoop of another line of the upgraded set
// =============================================================================
// X and Y share a set. Thread 1 reads X shared and holds Y, shared for an
// invalidating snoop and modified for a shared one. Thread 0 stores to X,
// plain or inside a transaction that has read Y, and the GRANT_E of its
// UPGRADE is held at the home node and let go in cycle R. A directed
// requester asks for Y so that its snoop reaches the L1 from 6 cycles before
// to 12 cycles after the GRANT_E, which puts the snoop's plan in the cycles
// around the start of the UPGRADE, whose line lock does not wait for the
// snoop's set lock. The invalidating snoop aborts the transaction. X must
// end exclusive with the store's value unless the transaction aborted, Y
// must answer as the reference model holds it, and every load and every
// snooped line must match the reference model.
STV_TEST(lock_upgrade_snoop_set) {
  env.home.config().grant_e_alone = false;
  bring_up(env);
  FabricLog log(env);
  env.home.config().latency_min = 8;
  env.home.config().latency_max = 8;
  std::map<long long, int> met;
  int aborted = 0;

  int index = 0;
  for (int op = SNP_SHARED; op <= SNP_INV && !Log::get().stopped(); ++op) {
    for (int tracked = 0; tracked < 2 && !Log::get().stopped(); ++tracked) {
      for (int k = -6; k <= 12 && !Log::get().stopped(); ++k) {
        const uint64_t x = kBase + 0x10000 + kLineBytes * uint64_t(index++ % kSets);
        const uint64_t y = x + kSetStride * uint64_t(1 + index / kSets);
        const uint64_t line = line_of(x);
        env.do_load(1, x);
        if (op == SNP_INV)
          env.do_load(1, y);
        else
          env.do_store(1, y, 0x7979000000000000ull | uint64_t(index));
        env.run(40);
        env.wait_idle();

        Watch watch(env, line, line_of(y));
        bool hold = true;
        env.home.answer_rule = [&](int id, int rop, bool repeat) {
          if (repeat || !hold || rop != REQ_UPGRADE) return int(ANSWER_SEND);
          watch.id = id;
          hold = false;
          return int(ANSWER_HOLD);
        };
        if (tracked) {
          env.do_tx(0, OP_TXBEGIN);
          env.do_load(0, y);
        }
        const uint64_t from = env.cycle();
        OpP st = env.core.store(0, x + 8, 0x5e75000000000000ull | (uint64_t(op) << 16) | uint64_t(index));
        env.run_until([&] { return watch.id >= 0 && env.home.held_answers(watch.id) == 1; }, 2000,
                      "the held GRANT_E");
        if (watch.id < 0) break;
        const uint64_t release = env.cycle() + 8;
        env.home.send_snoop_to_l1(op, line_of(y), uint64_t(int64_t(release) + 1 + k));
        env.run_until([&] { return env.cycle() == release; }, 20, "the release cycle");
        env.home.release_answers(watch.id);
        env.home.answer_rule = nullptr;
        env.wait(st, 4000);
        env.run_until([&] { return watch.seen.answer != 0; }, 2000, "the answer to the snoop of Y");
        bool tx_aborted = false;
        if (tracked) {
          OpP end = env.do_tx(0, OP_TXEND);
          tx_aborted = end->tx_rsp.status == TX_ABORTED;
        }
        aborted += tx_aborted;
        env.wait_idle();

        const Seen s = watch.seen;
        if (s.grant && s.snoop) ++met[(long long)s.snoop - (long long)s.grant];
        EXPECT(env, st->done, "%s %d cycles from the GRANT_E (%s store): the store did not complete",
               snoop_name(op), k, tracked ? "tracked" : "plain");
        EXPECT(env, log.count(REQ_UPGRADE, line, from) == 1 && log.count(REQ_RD_UNIQUE, line, from) == 0,
               "%s %d cycles from the GRANT_E: %d UPGRADE and %d RD_UNIQUE for X", snoop_name(op), k,
               log.count(REQ_UPGRADE, line, from), log.count(REQ_RD_UNIQUE, line, from));
        EXPECT(env, !tracked || op == SNP_SHARED || tx_aborted,
               "%s %d cycles from the GRANT_E: the transaction that read Y committed", snoop_name(op), k);

        // X stays exclusive after the UPGRADE, so a second store sends nothing
        if (!tx_aborted) {
          const uint64_t again = env.cycle();
          env.do_store(0, x + 16, 0x5e76000000000000ull | uint64_t(index));
          env.run(20);
          EXPECT(env, log.count(REQ_UPGRADE, line, again) + log.count(REQ_RD_UNIQUE, line, again) == 0,
                 "%s %d cycles from the GRANT_E: X was not left exclusive by its UPGRADE", snoop_name(op), k);
        }
        check_lines(env, {x, y});
      }
    }
  }
  print_offsets("lock_upgrade_snoop_set", met);
  printf("lock_upgrade_snoop_set: %d transactions aborted\n", aborted);
  EXPECT(env, met.count(0) && met.count(2) && met.count(4), "the snoops missed the cycles just behind the GRANT_E");
}
