// =============================================================================
// mshr_review.cpp : Accesses, fills and snoops around the MSHR send stage
// =============================================================================
#include "model_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x80380000ull;

}  // namespace

// A load misses, and a second access to the same line, a load of the other
// thread or a store of the same thread, is presented 0 to 5 cycles later.
// The second one meets the new MSHR in its allocation cycle, in the cycle
// between allocation and send, or after the REQ has left. Reads are granted
// shared. The line must be read exactly once, and a store that did not make
// the read unique must send one UPGRADE after the grant. Both accesses must
// complete with their data.
STV_TEST(mshr_join_before_send) {
  env.home.config().grant_e_alone = false;
  bring_up(env);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };

  int line_index = 0;
  for (int store = 0; store < 2 && !Log::get().stopped(); ++store) {
    for (int delay = 0; delay < 6 && !Log::get().stopped(); ++delay) {
      const uint64_t addr = kBase + 0x40 * uint64_t(line_index++);
      const uint64_t line = line_of(addr);
      const size_t from = log.reqs.size();
      OpP first = env.core.load(0, addr);
      env.run(uint64_t(delay));
      OpP second = store ? env.core.store(0, addr + 8, 0x5100 + uint64_t(delay)) : env.core.load(1, addr + 8);
      env.wait(first, 2000);
      env.wait(second, 2000);
      env.wait_idle();

      int reads = 0;
      int shared = 0;
      int upgrades = 0;
      for (size_t i = from; i < log.reqs.size(); ++i) {
        const FabReq& q = log.reqs[i].req;
        if (q.line != line || q.resend) continue;
        reads += q.op == REQ_RD_SHARED || q.op == REQ_RD_UNIQUE;
        shared += q.op == REQ_RD_SHARED;
        upgrades += q.op == REQ_UPGRADE;
      }
      const SentReq* sent = nullptr;
      for (size_t i = from; i < log.reqs.size(); ++i)
        if (log.reqs[i].req.line == line && !sent) sent = &log.reqs[i];
      printf("mshr_join_before_send: %s, accepted %lld cycles after the load, REQ %lld cycles after the load\n",
             store ? "store" : "load", (long long)(second->first_accept - first->first_accept),
             sent ? (long long)(sent->cycle - first->first_accept) : -1ll);
      EXPECT(env, reads == 1, "%s %d cycles after the load: the line was read %d times", store ? "store" : "load",
             delay, reads);
      EXPECT(env, upgrades == store * shared, "%s %d cycles after the load: %d UPGRADEs after %d RD_SHARED",
             store ? "store" : "load", delay, upgrades, shared);
      EXPECT(env, first->done && first->ld_rsp.status == LD_OK, "the first load returned %s",
             status_name(first->ld_rsp.status));
      EXPECT(env, second->done, "the second access did not complete");
    }
  }
  env.per_cycle = nullptr;
}

// A load misses and its grant is held. The grant is released in cycle R, and
// a second load to the line is presented in R - 4 to R + 8, so that it meets
// the MSHR before its data, in the cycle its beats arrive, in the cycle it
// hands the line over, or while the line waits for its install. The line must
// be requested once, and both loads must return its data.
STV_TEST(mshr_join_at_hand_over) {
  env.home.config().beat_swap = 0.0;
  bring_up(env);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };
  bool hold = true;
  env.home.answer_rule = [&](int, int op, bool repeat) {
    return op == REQ_RD_SHARED && !repeat && hold ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };

  int line_index = 0;
  for (int offset = -4; offset <= 8 && !Log::get().stopped(); ++offset) {
    const uint64_t addr = kBase + 0x4000 + 0x40 * uint64_t(line_index++);
    const uint64_t line = line_of(addr);
    hold = true;
    OpP first = env.core.load(0, addr);
    env.run_until([&] { return log.count(REQ_RD_SHARED, line) == 1; }, 200, "the RD_SHARED");
    const SentReq* sent = log.last(REQ_RD_SHARED, line);
    if (!sent) return;
    const int id = sent->req.id;
    env.run_until([&] { return env.home.held_answers(id) == 1; }, 200, "the held grant");
    env.run(10);

    const uint64_t release = env.cycle() + 4;
    OpP second;
    if (offset < 0) {
      env.run(uint64_t(4 + offset));
      second = env.core.load(1, addr + 8);
      env.run_until([&] { return env.cycle() == release; }, 10, "the release cycle");
      hold = false;
      env.home.release_answers(id, 1);
    } else {
      env.run(4);
      hold = false;
      env.home.release_answers(id, 1);
      env.run(uint64_t(offset));
      second = env.core.load(1, addr + 8);
    }
    env.wait(first, 2000);
    env.wait(second, 2000);
    env.wait_idle();
    const std::vector<SeenAnswer> beats = log.answers_of(id, release);
    printf("mshr_join_at_hand_over: second load accepted %lld cycles after the first beat\n",
           beats.empty() ? -99ll : (long long)second->first_accept - (long long)beats.front().cycle);
    EXPECT(env, log.count(REQ_RD_SHARED, line) == 1, "offset %d: the line was requested %d times", offset,
           log.count(REQ_RD_SHARED, line));
    EXPECT(env, first->done && first->ld_rsp.status == LD_OK && second->done && second->ld_rsp.status == LD_OK,
           "offset %d: the loads returned %s and %s", offset, status_name(first->ld_rsp.status),
           status_name(second->ld_rsp.status));
  }
  env.home.answer_rule = nullptr;
  env.per_cycle = nullptr;
}

// With REQ credits held, no COMP_ACK or other miss waiting and no writeback
// of the line, a load miss and a store miss accepted in cycle T must present
// their request in T+5, the earliest cycle that the misses section of the
// interface specification allows.
STV_TEST(mshr_miss_request_latency) {
  bring_up(env);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };
  env.wait_idle();

  for (int store = 0; store < 2 && !Log::get().stopped(); ++store) {
    const uint64_t addr = kBase + 0x8000 + 0x40 * uint64_t(store);
    const size_t from = log.reqs.size();
    OpP miss = store ? env.core.store(0, addr, 0x77) : env.core.load(0, addr);
    env.run_until([&] { return log.reqs.size() > from; }, 200, "the request");
    env.wait(miss, 2000);
    env.wait_idle();
    if (log.reqs.size() <= from) return;
    const SentReq& sent = log.reqs[from];
    const long long after = (long long)sent.cycle - (long long)miss->first_accept;
    printf("mshr_miss_request_latency: %s miss accepted in T, %s in T+%lld\n", store ? "store" : "load",
           req_name(sent.req.op), after);
    EXPECT(env, after == 5, "the %s miss presented its %s in T+%lld, T+5 expected", store ? "store" : "load",
           req_name(sent.req.op), after);
  }
  env.per_cycle = nullptr;
}

// Four loads miss on four lines and their grants are held, then released in
// one cycle, so the beats of the lines arrive interleaved in consecutive
// cycles. Each fill is written one cycle after its beat, in the cycle the next
// line's beat arrives. Every load must return its own line's data.
STV_TEST(mshr_interleaved_fills) {
  bring_up(env);
  FabricLog log(env);
  env.per_cycle = [&](uint64_t c) { log.sample(c); };
  bool hold = true;
  env.home.answer_rule = [&](int, int op, bool repeat) {
    return op == REQ_RD_SHARED && !repeat && hold ? int(ANSWER_HOLD) : int(ANSWER_SEND);
  };

  for (int round = 0; round < 4 && !Log::get().stopped(); ++round) {
    constexpr int kLines = 4;
    OpP loads[kLines];
    int ids[kLines];
    hold = true;
    for (int i = 0; i < kLines; ++i) {
      const uint64_t addr = kBase + 0xc000 + 0x400 * uint64_t(round) + 0x40 * uint64_t(i);
      loads[i] = env.core.load(i & 1, addr + 8 * uint64_t(i));
      env.run_until([&] { return log.count(REQ_RD_SHARED, line_of(addr)) == 1; }, 200, "a RD_SHARED");
      const SentReq* sent = log.last(REQ_RD_SHARED, line_of(addr));
      ids[i] = sent ? sent->req.id : -1;
    }
    env.run_until(
        [&] {
          for (int i = 0; i < kLines; ++i)
            if (env.home.held_answers(ids[i]) != 1) return false;
          return true;
        },
        400, "every held grant");
    hold = false;
    const uint64_t released = env.cycle();
    for (int i = 0; i < kLines; ++i) env.home.release_answers(ids[i], 1);
    for (int i = 0; i < kLines; ++i) {
      env.wait(loads[i], 2000);
      EXPECT(env, loads[i]->done && loads[i]->ld_rsp.status == LD_OK, "round %d: load %d returned %s", round, i,
             status_name(loads[i]->ld_rsp.status));
    }
    env.wait_idle();

    // The beats of different lines must have come in consecutive cycles
    int switches = 0;
    for (size_t k = 1; k < log.answers.size(); ++k) {
      const SeenAnswer& a = log.answers[k - 1];
      const SeenAnswer& b = log.answers[k];
      switches += a.cycle >= released && a.data && b.data && b.cycle == a.cycle + 1 && a.id != b.id;
    }
    EXPECT(env, switches >= kLines - 1, "set-up: round %d had only %d changes of line between consecutive beats",
           round, switches);
  }
  env.home.answer_rule = nullptr;
  env.per_cycle = nullptr;
}

// A line is held shared and a store to it misses, so an UPGRADE is allocated.
// An SNP_INV of the line is started from 10 cycles before to 9 cycles after
// the store, so that it invalidates the line before the store's lookup, in
// the MSHR's allocation cycle, between allocation and send, or after the
// UPGRADE has left. The store must complete, the line must be requested
// exactly once (UPGRADE, or RD_UNIQUE when the line was already gone), and a
// load must read the stored value.
STV_TEST(mshr_snoop_before_send) {
  env.home.config().grant_e_alone = false;
  bring_up(env);
  FabricLog log(env);
  uint64_t snooped = 0;
  env.per_cycle = [&](uint64_t c) {
    log.sample(c);
    if (env.in_.snp_valid) snooped = c;
  };

  for (int offset = -10; offset < 10 && !Log::get().stopped(); ++offset) {
    const uint64_t addr = kBase + 0x10000 + 0x40 * uint64_t(offset + 10);
    const uint64_t line = line_of(addr);
    env.do_load(0, addr);
    env.wait_idle();
    const size_t from = log.reqs.size();
    OpP store;
    if (offset < 0) {
      env.home.send_snoop_to_l1(SNP_INV, line, env.cycle());
      env.run(uint64_t(-offset));
      store = env.core.store(0, addr, 0xabc0 + uint64_t(offset + 10));
    } else {
      store = env.core.store(0, addr, 0xabc0 + uint64_t(offset + 10));
      env.run(uint64_t(offset));
      env.home.send_snoop_to_l1(SNP_INV, line, env.cycle());
    }
    env.wait(store, 2000);
    env.wait_idle();

    int requests = 0;
    const SentReq* first = nullptr;
    for (size_t i = from; i < log.reqs.size(); ++i) {
      const SentReq& r = log.reqs[i];
      if (r.req.line != line || r.req.resend || r.req.op == REQ_COMP_ACK) continue;
      ++requests;
      if (!first) first = &r;
    }
    printf("mshr_snoop_before_send: store accepted in T, SNP_INV in T%+lld, %s in T%+lld\n",
           (long long)snooped - (long long)store->first_accept, first ? req_name(first->req.op) : "nothing",
           first ? (long long)first->cycle - (long long)store->first_accept : 0ll);
    EXPECT(env, store->done, "offset %d: the store did not complete", offset);
    EXPECT(env, requests == 1 && (first->req.op == REQ_UPGRADE || first->req.op == REQ_RD_UNIQUE),
           "offset %d: %d requests for the line", offset, requests);
    OpP check = env.do_load(1, addr);
    EXPECT(env, check->ld_rsp.status == LD_OK, "offset %d: the load after the store returned %s", offset,
           status_name(check->ld_rsp.status));
  }
  env.per_cycle = nullptr;
}

// A clean shared line L of a full set holds a double-bit error in word 0.
// A load of that word invalidates L without notice, so the home node still
// counts the L1 as a sharer, and a store to L is presented from 6 cycles
// before to 6 cycles after that load, so that its UPGRADE may be allocated in
// the cycle the line is invalidated. A fill of M then takes the freed way
// while the UPGRADE waits at the home node. The dataless GRANT_E for L must
// not make M exclusive, so a later store to M, granted shared, must still
// send a request.
STV_TEST(mshr_upgrade_invalidate_sweep) {
  constexpr uint64_t kWayStride = 0x2000ull;
  constexpr int kSetWays = 8;
  env.home.config().grant_e_alone = false;
  bring_up(env);
  env.ref.provoked.ecc = true;
  env.apb_write(reg::kCtrl, 0);

  FabricLog log(env);
  for (int offset = -6; offset <= 6 && !Log::get().stopped(); ++offset) {
    const uint64_t l = kBase + 0x20000 + 0x40 * uint64_t(offset + 6);
    const uint64_t m = l + kWayStride * kSetWays;

    // L clean and shared with word 0 uncorrectable, the other ways shared
    env.apb_write(reg::kErrStatus, 1);
    if (!arm(env, reg::kInjData, 3, 5, 66)) return;
    env.do_load(1, l + 8);
    if (!injected(env)) return;
    for (int way = 1; way < kSetWays; ++way) env.do_load(1, l + kWayStride * uint64_t(way));
    env.wait_idle();

    // The bad load and the store, the UPGRADE held long at the home node
    env.home.config().latency_min = 600;
    env.home.config().latency_max = 600;
    OpP bad;
    OpP store;
    if (offset < 0) {
      store = env.core.store(0, l + 8, 0x1234000000000000ull | uint64_t(offset + 6));
      env.run(uint64_t(-offset));
      bad = env.core.load(1, l);
    } else {
      bad = env.core.load(1, l);
      env.run(uint64_t(offset));
      store = env.core.store(0, l + 8, 0x1234000000000000ull | uint64_t(offset + 6));
    }
    env.run(40);
    env.home.config().latency_min = 10;
    env.home.config().latency_max = 20;

    // M takes the freed way while the UPGRADE waits
    OpP fill_m = env.core.load(1, m);
    env.wait(fill_m, 400);
    env.wait(store, 3000);
    env.wait(bad, 3000);
    env.wait_idle();

    const size_t from = log.reqs.size();
    env.do_store(1, m, 0x5555000000000000ull | uint64_t(offset + 6));
    env.run(200);
    env.wait_idle();
    int on_m = 0;
    for (size_t i = from; i < log.reqs.size(); ++i) on_m += log.reqs[i].req.line == line_of(m);
    EXPECT(env, fill_m->done && fill_m->ld_rsp.status == LD_OK, "offset %d: fill of M returned %s", offset,
           status_name(fill_m->ld_rsp.status));
    EXPECT(env, on_m >= 1, "offset %d: the store to M, granted shared, was performed without a request", offset);
    OpP check = env.do_load(0, m);
    EXPECT(env, check->ld_rsp.status == LD_OK, "offset %d: load of M returned %s", offset,
           status_name(check->ld_rsp.status));
  }
}

// A transaction writes 16 lines of one set, so 8 of them move to the victim
// buffer, and commits. Loads of every line are presented 0 to 23 cycles
// after the commit, so that misses meet committed entries before, during and
// after their move into the writeback buffer. A miss on such a line must not
// request it before its WB_FULL, and every load must return the committed
// value.
STV_TEST(mshr_miss_during_victim_drain) {
  bring_up(env);
  constexpr uint64_t kStride = uint64_t(kSets) * kLineBytes;
  constexpr int kLines = kWays + 8;
  FabricLog log(env);

  for (int offset = 0; offset < 24 && !Log::get().stopped(); ++offset) {
    auto addr_of = [&](int i) { return kBase + 0x40000 + kLineBytes * uint64_t(offset) + kStride * uint64_t(i); };
    auto value_of = [&](int i) { return 0x7d00000000000000ull | (uint64_t(offset) << 8) | uint64_t(i); };

    env.do_tx(0, OP_TXBEGIN);
    for (int i = 0; i < kLines; ++i) env.do_store(0, addr_of(i), value_of(i));
    OpP end = env.do_tx(0, OP_TXEND);
    EXPECT(env, end->tx_rsp.status == TX_OK, "offset %d: TXEND status %d cause %s", offset, end->tx_rsp.status,
           cause_name(end->tx_rsp.cause));
    const size_t from = log.reqs.size();
    env.run(uint64_t(offset));
    std::vector<OpP> loads;
    for (int i = 0; i < kLines; ++i) loads.push_back(env.core.load(1, addr_of(i)));
    for (const OpP& op : loads) env.wait(op, 4000);
    env.wait_idle();

    int waited = 0;
    int reads = 0;
    for (int i = 0; i < kLines; ++i) {
      const OpP& op = loads[size_t(i)];
      EXPECT(env, op->done && op->ld_rsp.status == LD_OK && op->ld_rsp.data == value_of(i),
             "offset %d: load of line %d returned %s 0x%llx", offset, i, status_name(op->ld_rsp.status),
             (unsigned long long)op->ld_rsp.data);
      uint64_t written = 0;
      uint64_t requested = 0;
      for (size_t k = from; k < log.reqs.size(); ++k) {
        const SentReq& r = log.reqs[k];
        if (r.req.line != line_of(addr_of(i)) || r.req.resend) continue;
        if (r.req.op == REQ_WB_FULL && !written) written = r.cycle;
        if ((r.req.op == REQ_RD_SHARED || r.req.op == REQ_RD_UNIQUE) && !requested) requested = r.cycle;
      }
      reads += requested != 0;
      waited += requested && written && op->first_accept < written;
      EXPECT(env, !requested || (written && written < requested),
             "offset %d: line %d was requested in cycle %llu before its WB_FULL (%llu)", offset, i,
             (unsigned long long)requested, (unsigned long long)written);
    }
    printf("mshr_miss_during_victim_drain: offset %d, %d lines read again, %d accepted before their WB_FULL\n",
           offset, reads, waited);
  }
}
