// =============================================================================
// token_steps.h : escalation setup of the token release tests
// =============================================================================
#pragma once

#include <cstdint>

#include "model_steps.h"

namespace stv {
namespace cases {

inline void token_bring_up(Env& env, uint64_t timeout) {
  bring_up(env);
  set_timeout(env, timeout);
  watch_token(env);
}

// Four constrained aborts of the thread at addr, then its fifth constrained
// TXBEGIN takes the token
inline void escalate(Env& env, int thread, uint64_t addr) {
  saturate_aborts(env, thread, addr);
  env.do_tx(thread, OP_TXBEGIN, true);
  EXPECT(env, env.ref.thread(thread).escalated && env.home.token_holder() == kL1,
         "the fifth constrained TXBEGIN of thread %d did not escalate", thread);
}

// Once every answer has settled, twice FAB_TIMEOUT later, nobody holds the
// token
inline void check_token_free(Env& env, uint64_t timeout) {
  clear_rules(env);
  env.wait_idle();
  env.run(2 * timeout);
  EXPECT(env, env.home.token_holder() < 0, "the token is still held at the end");
  env.per_cycle = nullptr;
  env.home.l1_escalated = nullptr;
}

}  // namespace cases
}  // namespace stv
