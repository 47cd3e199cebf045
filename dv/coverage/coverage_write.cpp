// =============================================================================
// coverage_write.cpp : write coverage data when the harness ends
// =============================================================================

#include "verilated.h"
#include "verilated_cov.h"

namespace stv {
class Dut;
}

// The harness does not write coverage, and its context is deleted with the
// Dut object. The coverage build links with --wrap on the Dut destructor, so
// that the data is written here first, to the file that
// +verilator+coverage+file+ names.
extern "C" void __real__ZN3stv3DutD1Ev(stv::Dut* self);

extern "C" void __wrap__ZN3stv3DutD1Ev(stv::Dut* self) {
  VerilatedContext* context = Verilated::lastContextp();
  if (context != nullptr) context->coveragep()->write();
  __real__ZN3stv3DutD1Ev(self);
}
