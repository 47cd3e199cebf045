// =============================================================================
// dut.cpp : Verilated testbench wrapper
// =============================================================================
#include "dut.h"

#include <cstdlib>
#include <string>

#include "Vstv_tb.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_fst_c.h"
#endif

namespace stv {

namespace {

// Wide Verilator signals are arrays of 32-bit words, least significant first
template <size_t N>
void put_beat(VlWide<N>& wide, const Beat& beat) {
  for (int w = 0; w < 4; ++w) {
    wide[2 * w] = uint32_t(beat.word[w]);
    wide[2 * w + 1] = uint32_t(beat.word[w] >> 32);
  }
}

template <size_t N>
void get_beat(const VlWide<N>& wide, Beat& beat) {
  for (int w = 0; w < 4; ++w) {
    beat.word[w] = uint64_t(wide[2 * w]) | (uint64_t(wide[2 * w + 1]) << 32);
  }
}

template <size_t N>
uint64_t wide_bits(const VlWide<N>& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    int bit = lsb + b;
    if ((wide[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t(1) << b;
  }
  return value;
}

uint64_t bits(uint64_t value, int lsb, int width) {
  return (value >> lsb) & ((width >= 64) ? ~uint64_t(0) : ((uint64_t(1) << width) - 1));
}

}  // namespace

// A build with --trace-fst writes STV_TRACE (an FST file) for the cycles from
// STV_TRACE_FROM to STV_TRACE_TO
struct Dut::Trace {
#if VM_TRACE
  VerilatedFstC file;
#endif
  uint64_t from = 0;
  uint64_t to = ~uint64_t(0);
};

Dut::Dut(int argc, char** argv, uint64_t seed) : ctx_(new VerilatedContext) {
  ctx_->debug(0);
  ctx_->randReset(2);
  ctx_->randSeed(int(seed & 0x7fffffff));
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);
  top_.reset(new Vstv_tb(ctx_.get(), "stv_tb"));
  // Flops start random, and a reset net that starts at its asserted value
  // gives no edge, so two clock edges in reset with assertions off bring the
  // model to its reset state before cycle 0.
  ctx_->assertOn(false);
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  top_->rst_ni = 0;
  top_->eval();
  for (int i = 0; i < 2; ++i) {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }
  ctx_->assertOn(true);

#if VM_TRACE
  if (const char* path = std::getenv("STV_TRACE")) {
    ctx_->traceEverOn(true);
    trace_.reset(new Trace);
    if (const char* from = std::getenv("STV_TRACE_FROM")) trace_->from = std::strtoull(from, nullptr, 0);
    if (const char* to = std::getenv("STV_TRACE_TO")) trace_->to = std::strtoull(to, nullptr, 0);
    top_->trace(&trace_->file, 99);
    trace_->file.open(path);
  }
#endif
}

Dut::~Dut() {
#if VM_TRACE
  if (trace_) trace_->file.close();
#endif
}

void Dut::finish() { top_->final(); }

void Dut::dump() {
#if VM_TRACE
  if (trace_ && cycle_ >= trace_->from && cycle_ <= trace_->to) trace_->file.dump(ctx_->time());
#endif
}

bool Dut::assertion_failed() const { return ctx_->gotError(); }

void Dut::drive(const DutInputs& in) {
  top_->rst_ni = in.rst_n;

  top_->ld_req_valid_i = uint8_t(in.ld_valid[0] | (in.ld_valid[1] << 1));
  top_->ld_req_thread_i = uint8_t((in.ld[0].thread & 1) | ((in.ld[1].thread & 1) << 1));
  top_->ld_req_id0_i = uint8_t(in.ld[0].id);
  top_->ld_req_id1_i = uint8_t(in.ld[1].id);
  top_->ld_req_addr0_i = in.ld[0].addr & kPaddrMask;
  top_->ld_req_addr1_i = in.ld[1].addr & kPaddrMask;
  top_->ld_req_size0_i = uint8_t(in.ld[0].size);
  top_->ld_req_size1_i = uint8_t(in.ld[1].size);

  top_->st_req_valid_i = in.st_valid;
  top_->st_req_thread_i = in.st.thread & 1;
  top_->st_req_op_i = uint8_t(in.st.op);
  top_->st_req_addr_i = in.st.addr & kPaddrMask;
  top_->st_req_data_i = in.st.data;
  top_->st_req_mask_i = in.st.mask;
  top_->st_req_constrained_i = in.st.constrained;
  top_->st_req_code_i = in.st.code;

  top_->fab_req_credit_i = in.req_credit;
  top_->fab_wdat_credit_i = in.wdat_credit;
  top_->fab_srsp_credit_i = in.srsp_credit;

  top_->fab_snp_valid_i = in.snp_valid;
  top_->fab_snp_op_i = uint8_t(in.snp.op);
  top_->fab_snp_id_i = uint8_t(in.snp.id);
  top_->fab_snp_addr_i = in.snp.line;

  top_->fab_rsp_valid_i = in.rsp_valid;
  top_->fab_rsp_op_i = uint8_t(in.rsp.op);
  top_->fab_rsp_id_i = uint8_t(in.rsp.id);
  top_->fab_rsp_gen_i = uint8_t(in.rsp.gen);

  top_->fab_rdat_valid_i = in.rdat_valid;
  top_->fab_rdat_id_i = uint8_t(in.rdat.id);
  top_->fab_rdat_gen_i = uint8_t(in.rdat.gen);
  top_->fab_rdat_exclusive_i = in.rdat.exclusive;
  top_->fab_rdat_beat_i = uint8_t(in.rdat.beat);
  put_beat(top_->fab_rdat_data_i, in.rdat.data);
  top_->fab_rdat_poison_i = in.rdat.data.poison;

  top_->apb_psel_i = in.psel;
  top_->apb_penable_i = in.penable;
  top_->apb_pwrite_i = in.pwrite;
  top_->apb_paddr_i = uint16_t(in.paddr);
  top_->apb_pwdata_i = in.pwdata;
}

void Dut::settle(const DutInputs& in) {
  drive(in);
  top_->eval();
}

void Dut::sample(DutOutputs& out) {
  for (int p = 0; p < 2; ++p) {
    out.ld_ready[p] = (top_->ld_req_ready_o >> p) & 1;
    out.ld_rsp_valid[p] = (top_->ld_rsp_valid_o >> p) & 1;
    out.st_ready[p] = (top_->st_req_ready_o >> p) & 1;
    out.tx_rsp_valid[p] = (top_->tx_rsp_valid_o >> p) & 1;
    out.abort_valid[p] = (top_->abort_valid_o >> p) & 1;
    out.ld_rsp[p].port = p;
    out.ld_rsp[p].thread = (top_->ld_rsp_thread_o >> p) & 1;
    out.tx_rsp[p].thread = (top_->tx_rsp_thread_o >> p) & 1;
    out.tx_rsp[p].status = (top_->tx_rsp_status_o >> p) & 1;
    out.tx_rsp[p].conflict_valid = (top_->tx_rsp_conflict_valid_o >> p) & 1;
    out.abort_note[p].thread = (top_->abort_thread_o >> p) & 1;
  }
  out.ld_rsp[0].id = top_->ld_rsp_id0_o;
  out.ld_rsp[1].id = top_->ld_rsp_id1_o;
  out.ld_rsp[0].data = top_->ld_rsp_data0_o;
  out.ld_rsp[1].data = top_->ld_rsp_data1_o;
  out.ld_rsp[0].status = top_->ld_rsp_status0_o;
  out.ld_rsp[1].status = top_->ld_rsp_status1_o;

  out.tx_rsp[0].op = top_->tx_rsp_op0_o;
  out.tx_rsp[1].op = top_->tx_rsp_op1_o;
  out.tx_rsp[0].depth = top_->tx_rsp_depth0_o;
  out.tx_rsp[1].depth = top_->tx_rsp_depth1_o;
  out.tx_rsp[0].cause = top_->tx_rsp_cause0_o;
  out.tx_rsp[1].cause = top_->tx_rsp_cause1_o;
  out.tx_rsp[0].code = top_->tx_rsp_code0_o;
  out.tx_rsp[1].code = top_->tx_rsp_code1_o;
  out.tx_rsp[0].conflict_addr = top_->tx_rsp_conflict_addr0_o;
  out.tx_rsp[1].conflict_addr = top_->tx_rsp_conflict_addr1_o;
  out.tx_rsp[0].retry = top_->tx_rsp_retry0_o;
  out.tx_rsp[1].retry = top_->tx_rsp_retry1_o;
  out.abort_note[0].cause = top_->abort_cause0_o;
  out.abort_note[1].cause = top_->abort_cause1_o;

  out.fab_reset = top_->fab_reset_o;
  out.req_valid = top_->fab_req_valid_o;
  out.req.op = top_->fab_req_op_o;
  out.req.id = top_->fab_req_id_o;
  out.req.gen = top_->fab_req_gen_o;
  out.req.resend = top_->fab_req_resend_o;
  out.req.line = top_->fab_req_addr_o;

  out.wdat_valid = top_->fab_wdat_valid_o;
  out.wdat.snoop = top_->fab_wdat_snoop_o;
  out.wdat.id = top_->fab_wdat_id_o;
  out.wdat.beat = top_->fab_wdat_beat_o;
  get_beat(top_->fab_wdat_data_o, out.wdat.data);
  out.wdat.data.poison = top_->fab_wdat_poison_o;

  out.srsp_valid = top_->fab_srsp_valid_o;
  out.srsp.op = top_->fab_srsp_op_o;
  out.srsp.id = top_->fab_srsp_id_o;
  out.snp_credit = top_->fab_snp_credit_o;

  out.pready = top_->apb_pready_o;
  out.prdata = top_->apb_prdata_o;
  out.pslverr = top_->apb_pslverr_o;
  out.irq = top_->irq_o;
}

void Dut::edge() {
  dump();
  top_->clk_i = 1;
  top_->eval();
  ctx_->timeInc(1);
  dump();
  top_->clk_i = 0;
  top_->eval();
  ctx_->timeInc(1);
  ++cycle_;
}

// =============================================================================
// Layout self-test
// =============================================================================
// The C++ side packs fields in stv_pkg declaration order, first field most
// significant. The widths below are the C++ view and must match $bits().
bool Dut::check_layout(std::string& why) {
  static const uint32_t expected[13] = {
      1 + kLoadIdBits + kPaddrBits + 2,                              // load_req_t
      1 + kLoadIdBits + 64 + 3,                                      // load_rsp_t
      1 + 3 + kPaddrBits + 64 + 8 + 1 + 8,                           // store_req_t
      1 + 3 + 1 + kDepthBits + 4 + 8 + 1 + kPaddrBits + 2,           // tx_rsp_t
      1 + 4,                                                         // abort_note_t
      4 + kFabIdBits + 1 + 1 + kLineAddrBits,                        // fab_req_t
      1 + kFabIdBits + 1 + 256 + 4,                                  // fab_wdat_t
      1 + kSnoopIdBits + kLineAddrBits,                              // fab_snp_t
      2 + kSnoopIdBits,                                              // fab_srsp_t
      2 + kFabIdBits + 1,                                            // fab_rsp_t
      kFabIdBits + 1 + 1 + 1 + 256 + 4,                              // fab_rdat_t
      1 + 1 + 1 + 12 + 32,                                           // apb_req_t
      1 + 32 + 1                                                     // apb_rsp_t
  };
  static const char* names[13] = {"load_req_t", "load_rsp_t",  "store_req_t", "tx_rsp_t",
                                  "abort_note_t", "fab_req_t", "fab_wdat_t",  "fab_snp_t",
                                  "fab_srsp_t", "fab_rsp_t",   "fab_rdat_t",  "apb_req_t",
                                  "apb_rsp_t"};
  for (int i = 0; i < 13; ++i) {
    if (top_->lb_widths_o[i] != expected[i]) {
      why = std::string(names[i]) + " is " + std::to_string(top_->lb_widths_o[i]) +
            " bits, the harness expects " + std::to_string(expected[i]);
      return false;
    }
  }

  Rng rng(0x1a40);
  DutInputs in;
  for (int trial = 0; trial < 64; ++trial) {
    in.rst_n = false;
    in.ld[0].thread = int(rng.below(2));
    in.ld[0].id = int(rng.below(64));
    in.ld[0].addr = rng.next() & kPaddrMask;
    in.ld[0].size = int(rng.below(4));
    in.st.thread = int(rng.below(2));
    in.st.op = int(rng.below(7));
    in.st.addr = rng.next() & kPaddrMask;
    in.st.data = rng.next();
    in.st.mask = uint8_t(rng.next());
    in.st.constrained = rng.below(2);
    in.st.code = uint8_t(rng.next());
    in.rdat.id = int(rng.below(64));
    in.rdat.gen = int(rng.below(2));
    in.rdat.exclusive = rng.below(2);
    in.rdat.beat = int(rng.below(2));
    for (auto& w : in.rdat.data.word) w = rng.next();
    in.rdat.data.poison = uint8_t(rng.below(16));
    in.snp.op = int(rng.below(2));
    in.snp.id = int(rng.below(64));
    in.snp.line = rng.next() & ((uint64_t(1) << kLineAddrBits) - 1);
    drive(in);
    top_->eval();

    uint64_t ld = top_->lb_ld_req0_o;
    uint64_t want_ld = (uint64_t(in.ld[0].thread) << 52) | (uint64_t(in.ld[0].id) << 46) |
                       (in.ld[0].addr << 2) | uint64_t(in.ld[0].size);
    if (ld != want_ld) {
      why = "load_req_t field order differs from the harness";
      return false;
    }

    const auto& st = top_->lb_st_req_o;
    if (wide_bits(st, 0, 8) != in.st.code || wide_bits(st, 8, 1) != uint64_t(in.st.constrained) ||
        wide_bits(st, 9, 8) != in.st.mask || wide_bits(st, 17, 64) != in.st.data ||
        wide_bits(st, 81, 44) != in.st.addr || wide_bits(st, 125, 3) != uint64_t(in.st.op) ||
        wide_bits(st, 128, 1) != uint64_t(in.st.thread)) {
      why = "store_req_t field order differs from the harness";
      return false;
    }

    const auto& rd = top_->lb_rdat_o;
    Beat got;
    VlWide<8> data_part;
    for (int w = 0; w < 8; ++w) data_part[w] = uint32_t(wide_bits(rd, 4 + 32 * w, 32));
    get_beat(data_part, got);
    bool data_ok = true;
    for (int w = 0; w < 4; ++w) data_ok &= got.word[w] == in.rdat.data.word[w];
    if (!data_ok || wide_bits(rd, 0, 4) != in.rdat.data.poison ||
        wide_bits(rd, 260, 1) != uint64_t(in.rdat.beat) ||
        wide_bits(rd, 261, 1) != uint64_t(in.rdat.exclusive) ||
        wide_bits(rd, 262, 1) != uint64_t(in.rdat.gen) ||
        wide_bits(rd, 263, 6) != uint64_t(in.rdat.id)) {
      why = "fab_rdat_t field order differs from the harness";
      return false;
    }

    uint64_t snp = top_->lb_snp_o;
    if (bits(snp, 0, kLineAddrBits) != in.snp.line || bits(snp, 38, 6) != uint64_t(in.snp.id) ||
        bits(snp, 44, 1) != uint64_t(in.snp.op)) {
      why = "fab_snp_t field order differs from the harness";
      return false;
    }
  }
  return true;
}

}  // namespace stv
