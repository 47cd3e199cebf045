// =============================================================================
// fabric_steps.h : credit gate and held answers at the fabric port
// =============================================================================
#pragma once

#include <cstdint>

#include "case_tools.h"

namespace stv {
namespace cases {

// REQ credit pulses from the home node, withheld while closed and handed on
// later one per cycle
struct CreditGate {
  bool closed = false;
  int owed = 0;
  uint64_t handed = 0;

  void step(Env& env, uint64_t c) {
    if (closed && env.in_.req_credit) {
      env.in_.req_credit = false;
      ++owed;
      env.dut_.settle(env.in_);
    } else if (!closed && owed > 0 && !env.in_.req_credit) {
      env.in_.req_credit = true;
      --owed;
      handed = c;
      env.dut_.settle(env.in_);
    }
  }
};

// Holds the answer to the first original request of op and sends every other.
// The rule keeps a reference to held, which must outlive it.
inline void hold_first(Env& env, int op, bool& held) {
  env.home.answer_rule = [op, &held](int, int request_op, bool repeat) {
    if (request_op == op && !repeat && !held) {
      held = true;
      return int(ANSWER_HOLD);
    }
    return int(ANSWER_SEND);
  };
}

}  // namespace cases
}  // namespace stv
