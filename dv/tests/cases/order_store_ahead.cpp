// =============================================================================
// order_store_ahead.cpp : sibling store accepted just ahead of a load
// =============================================================================
#include <cstdio>
#include <string>

#include "order_steps.h"

using namespace stv;
using namespace stv::cases;

namespace {

constexpr uint64_t kBase = 0x81140000ull;
constexpr uint64_t kWait = 2000;

struct Case {
  int port = 0;
  int loader = 0;
  bool load_tracked = false;
  bool store_tracked = false;
  int gap = 1;
};

std::string describe(const Case& c) {
  char text[200];
  snprintf(text, sizeof text, "port %d, %s load of thread %d %d cycles after %s store of thread %d", c.port,
           c.load_tracked ? "tracked" : "untracked", c.loader, c.gap, c.store_tracked ? "a tracked" : "an untracked",
           1 - c.loader);
  return text;
}

// =============================================================================
// One round
// =============================================================================
void one(Env& env, const Case& c, int round) {
  const std::string name = describe(c);
  const uint64_t word = kBase + kLineBytes * uint64_t(round) + 8 * uint64_t(round % 8);
  const uint64_t old_value = 0x5e5e000000000000ull | uint64_t(round) << 8 | 0x0d;
  const uint64_t new_value = 0x7a7a000000000000ull | uint64_t(round) << 8 | 0x1e;
  const int writer = 1 - c.loader;

  // The line is modified and both store queues are empty
  env.do_store(0, word, old_value);
  fence(env);
  if (Log::get().stopped()) return;
  if (c.load_tracked) env.do_tx(c.loader, OP_TXBEGIN);
  if (c.store_tracked) env.do_tx(writer, OP_TXBEGIN);

  // Schedule
  const uint64_t store_at = env.cycle() + 2;
  const uint64_t load_at = store_at + uint64_t(c.gap);
  OpP load = env.core.load(c.loader, word, SIZE_8, c.port);
  load->not_before = load_at;
  OpP store = env.core.store(writer, word, new_value);
  store->not_before = store_at;

  AbortNotes notes;
  env.per_cycle = [&](uint64_t cycle) { notes.sample(env, cycle); };
  env.run_until([&] { return load->done && store->accepted; }, kWait, "the load and the store");
  env.run(8);
  env.per_cycle = nullptr;
  if (Log::get().stopped()) return;

  RoundChecks checks(env);
  checks.prefix("round " + std::to_string(round) + ": " + name);
  const bool placed = store->accept_cycle == store_at && load->first_accept == load_at;
  checks.expect(placed, "the store was accepted in %lld and the load in %lld, %llu and %llu planned",
                (long long)store->accept_cycle, (long long)load->first_accept, (unsigned long long)store_at,
                (unsigned long long)load_at);
  if (!placed) return;

  // An untracked store is simply seen. A tracked one puts the line in its
  // writer's write set, so the load aborts the writer, replays and then
  // finds the rolled-back word.
  const uint64_t want = c.store_tracked ? old_value : new_value;
  checks.load(load, "the load", want);
  checks.expect((load->replays > 0) == c.store_tracked, "the load replayed %d times", load->replays);
  checks.no_note(notes, c.loader, "the loader");
  if (c.store_tracked) checks.conflict_note(notes, writer, "the writer");

  // Close both transactions
  if (c.load_tracked) checks.commit(env.do_tx(c.loader, OP_TXEND), "the loader's TXEND");
  if (c.store_tracked) checks.conflict_end(env.do_tx(writer, OP_TXEND), "the writer's TXEND");
  fence(env);

  checks.load(env.do_load(c.loader, word), "a later load", want);
  if (env.opt.verbose) printf("order_store_ahead: round %d: %s\n", round, name.c_str());
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================
// A sibling store of a modified line is accepted with both store queues
// empty, so it enters the store pipe in its acceptance cycle, and a load of
// the same word follows one or two cycles later on either port. The store is
// ordered first and the load sees it (interface specification, sections 4.2
// and 8). A tracked store then makes the load abort the writer with
// CONFLICT_SIB and replay, while a tracked loader commits in every round.
STV_TEST(order_store_ahead) {
  bring_up(env);
  int round = 0;
  for (int port = 0; port < 2; ++port)
    for (int loader = 0; loader < 2; ++loader)
      for (int load_tracked = 0; load_tracked < 2; ++load_tracked)
        for (int store_tracked = 0; store_tracked < 2; ++store_tracked)
          for (int gap = 1; gap <= 2; ++gap) {
            if (Log::get().stopped()) break;
            Case c;
            c.port = port;
            c.loader = loader;
            c.load_tracked = load_tracked;
            c.store_tracked = store_tracked;
            c.gap = gap;
            one(env, c, round++);
          }
  printf("order_store_ahead: %d rounds\n", round);
}
