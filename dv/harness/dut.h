// =============================================================================
// dut.h : Verilated testbench wrapper, one call per clock cycle
// =============================================================================
#pragma once

#include <memory>

#include "common.h"

class Vstv_tb;
class VerilatedContext;

namespace stv {

// Inputs driven for one cycle
struct DutInputs {
  bool rst_n = false;
  bool ld_valid[2] = {false, false};
  LoadReq ld[2];
  bool st_valid = false;
  StoreReq st;
  bool req_credit = false;
  bool wdat_credit = false;
  bool srsp_credit = false;
  bool snp_valid = false;
  FabSnp snp;
  bool rsp_valid = false;
  FabRsp rsp;
  bool rdat_valid = false;
  FabRdat rdat;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
};

// Outputs sampled before the rising edge
struct DutOutputs {
  bool ld_ready[2] = {false, false};
  bool ld_rsp_valid[2] = {false, false};
  LoadRsp ld_rsp[2];
  bool st_ready[2] = {false, false};
  bool tx_rsp_valid[2] = {false, false};
  TxRsp tx_rsp[2];
  bool abort_valid[2] = {false, false};
  AbortNote abort_note[2];
  bool fab_reset = false;
  bool req_valid = false;
  FabReq req;
  bool wdat_valid = false;
  FabWdat wdat;
  bool srsp_valid = false;
  FabSrsp srsp;
  bool snp_credit = false;
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
  bool irq = false;
};

class Dut {
 public:
  Dut(int argc, char** argv, uint64_t seed);
  ~Dut();

  // Drive `in`, settle, sample into `out`; then clock one rising edge.
  void settle(const DutInputs& in);
  void sample(DutOutputs& out);
  void edge();
  void finish();
  uint64_t cycle() const { return cycle_; }
  bool assertion_failed() const;

  // Layout self-test against the packed SystemVerilog structs
  bool check_layout(std::string& why);

 private:
  struct Trace;
  void drive(const DutInputs& in);
  void dump();
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vstv_tb> top_;
  std::unique_ptr<Trace> trace_;
  uint64_t cycle_ = 0;
};

}  // namespace stv
