// =============================================================================
// stv_tb.sv : Verilator top with flat ports for the C++ harness
// =============================================================================

module stv_tb
  import stv_pkg::*;
(
    input logic clk_i,
    // The reset assertions sample rst_ni on the clock while the design uses
    // it as an asynchronous reset, which Verilator reports on this net.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // ===========================================================================
    // Load ports
    // ===========================================================================
    input  logic [           1:0] ld_req_valid_i,
    output logic [           1:0] ld_req_ready_o,
    input  logic [           1:0] ld_req_thread_i,
    input  logic [LoadIdBits-1:0] ld_req_id0_i,
    input  logic [LoadIdBits-1:0] ld_req_id1_i,
    input  logic [ PaddrBits-1:0] ld_req_addr0_i,
    input  logic [ PaddrBits-1:0] ld_req_addr1_i,
    input  logic [           1:0] ld_req_size0_i,
    input  logic [           1:0] ld_req_size1_i,
    output logic [           1:0] ld_rsp_valid_o,
    output logic [           1:0] ld_rsp_thread_o,
    output logic [LoadIdBits-1:0] ld_rsp_id0_o,
    output logic [LoadIdBits-1:0] ld_rsp_id1_o,
    output logic [  WordBits-1:0] ld_rsp_data0_o,
    output logic [  WordBits-1:0] ld_rsp_data1_o,
    output logic [           2:0] ld_rsp_status0_o,
    output logic [           2:0] ld_rsp_status1_o,

    // ===========================================================================
    // Store and TX operation port
    // ===========================================================================
    input  logic                 st_req_valid_i,
    output logic [          1:0] st_req_ready_o,
    input  logic                 st_req_thread_i,
    input  logic [          2:0] st_req_op_i,
    input  logic [PaddrBits-1:0] st_req_addr_i,
    input  logic [ WordBits-1:0] st_req_data_i,
    input  logic [          7:0] st_req_mask_i,
    input  logic                 st_req_constrained_i,
    input  logic [          7:0] st_req_code_i,

    // ===========================================================================
    // TX responses and abort notes
    // ===========================================================================
    output logic [          1:0] tx_rsp_valid_o,
    output logic [          1:0] tx_rsp_thread_o,
    output logic [          2:0] tx_rsp_op0_o,
    output logic [          2:0] tx_rsp_op1_o,
    output logic [          1:0] tx_rsp_status_o,
    output logic [DepthBits-1:0] tx_rsp_depth0_o,
    output logic [DepthBits-1:0] tx_rsp_depth1_o,
    output logic [          3:0] tx_rsp_cause0_o,
    output logic [          3:0] tx_rsp_cause1_o,
    output logic [          7:0] tx_rsp_code0_o,
    output logic [          7:0] tx_rsp_code1_o,
    output logic [          1:0] tx_rsp_conflict_valid_o,
    output logic [PaddrBits-1:0] tx_rsp_conflict_addr0_o,
    output logic [PaddrBits-1:0] tx_rsp_conflict_addr1_o,
    output logic [          1:0] tx_rsp_retry0_o,
    output logic [          1:0] tx_rsp_retry1_o,
    output logic [          1:0] abort_valid_o,
    output logic [          1:0] abort_thread_o,
    output logic [          3:0] abort_cause0_o,
    output logic [          3:0] abort_cause1_o,

    // ===========================================================================
    // Fabric
    // ===========================================================================
    output logic                    fab_reset_o,
    output logic                    fab_req_valid_o,
    output logic [             3:0] fab_req_op_o,
    output logic [   FabIdBits-1:0] fab_req_id_o,
    output logic                    fab_req_gen_o,
    output logic                    fab_req_resend_o,
    output logic [LineAddrBits-1:0] fab_req_addr_o,
    input  logic                    fab_req_credit_i,

    output logic                    fab_wdat_valid_o,
    output logic                    fab_wdat_snoop_o,
    output logic [   FabIdBits-1:0] fab_wdat_id_o,
    output logic                    fab_wdat_beat_o,
    output logic [ FabDataBits-1:0] fab_wdat_data_o,
    output logic [FabBeatWords-1:0] fab_wdat_poison_o,
    input  logic                    fab_wdat_credit_i,

    output logic                   fab_srsp_valid_o,
    output logic [            1:0] fab_srsp_op_o,
    output logic [SnoopIdBits-1:0] fab_srsp_id_o,
    input  logic                   fab_srsp_credit_i,

    input  logic                    fab_snp_valid_i,
    input  logic                    fab_snp_op_i,
    input  logic [ SnoopIdBits-1:0] fab_snp_id_i,
    input  logic [LineAddrBits-1:0] fab_snp_addr_i,
    output logic                    fab_snp_credit_o,

    input logic                 fab_rsp_valid_i,
    input logic [          1:0] fab_rsp_op_i,
    input logic [FabIdBits-1:0] fab_rsp_id_i,
    input logic                 fab_rsp_gen_i,

    input logic                    fab_rdat_valid_i,
    input logic [   FabIdBits-1:0] fab_rdat_id_i,
    input logic                    fab_rdat_gen_i,
    input logic                    fab_rdat_exclusive_i,
    input logic                    fab_rdat_beat_i,
    input logic [ FabDataBits-1:0] fab_rdat_data_i,
    input logic [FabBeatWords-1:0] fab_rdat_poison_i,

    // ===========================================================================
    // Registers
    // ===========================================================================
    input  logic                   apb_psel_i,
    input  logic                   apb_penable_i,
    input  logic                   apb_pwrite_i,
    input  logic [ApbAddrBits-1:0] apb_paddr_i,
    input  logic [           31:0] apb_pwdata_i,
    output logic                   apb_pready_o,
    output logic [           31:0] apb_prdata_o,
    output logic                   apb_pslverr_o,
    output logic                   irq_o,

    // ===========================================================================
    // Layout self-test
    // ===========================================================================
    output logic [$bits(load_req_t)-1:0] lb_ld_req0_o,
    output logic [$bits(store_req_t)-1:0] lb_st_req_o,
    output logic [$bits(fab_rdat_t)-1:0] lb_rdat_o,
    output logic [$bits(fab_snp_t)-1:0] lb_snp_o,
    output logic [12:0][31:0] lb_widths_o
);

  // ===========================================================================
  // Packing
  // ===========================================================================
  load_req_t   [1:0] ld_req;
  load_rsp_t   [1:0] ld_rsp;
  store_req_t        st_req;
  tx_rsp_t     [1:0] tx_rsp;
  abort_note_t [1:0] abort_note;
  fab_req_t          fab_req;
  fab_wdat_t         fab_wdat;
  fab_snp_t          fab_snp;
  fab_srsp_t         fab_srsp;
  fab_rsp_t          fab_rsp;
  fab_rdat_t         fab_rdat;
  apb_req_t          apb_req;
  apb_rsp_t          apb_rsp;

  assign ld_req[0].thread        = ld_req_thread_i[0];
  assign ld_req[0].id            = ld_req_id0_i;
  assign ld_req[0].addr          = ld_req_addr0_i;
  assign ld_req[0].size          = access_size_e'(ld_req_size0_i);
  assign ld_req[1].thread        = ld_req_thread_i[1];
  assign ld_req[1].id            = ld_req_id1_i;
  assign ld_req[1].addr          = ld_req_addr1_i;
  assign ld_req[1].size          = access_size_e'(ld_req_size1_i);

  assign ld_rsp_thread_o         = {ld_rsp[1].thread, ld_rsp[0].thread};
  assign ld_rsp_id0_o            = ld_rsp[0].id;
  assign ld_rsp_id1_o            = ld_rsp[1].id;
  assign ld_rsp_data0_o          = ld_rsp[0].data;
  assign ld_rsp_data1_o          = ld_rsp[1].data;
  assign ld_rsp_status0_o        = ld_rsp[0].status;
  assign ld_rsp_status1_o        = ld_rsp[1].status;

  assign st_req.thread           = st_req_thread_i;
  assign st_req.op               = store_op_e'(st_req_op_i);
  assign st_req.addr             = st_req_addr_i;
  assign st_req.data             = st_req_data_i;
  assign st_req.mask             = st_req_mask_i;
  assign st_req.constrained      = st_req_constrained_i;
  assign st_req.code             = st_req_code_i;

  assign tx_rsp_thread_o         = {tx_rsp[1].thread, tx_rsp[0].thread};
  assign tx_rsp_op0_o            = tx_rsp[0].op;
  assign tx_rsp_op1_o            = tx_rsp[1].op;
  assign tx_rsp_status_o         = {tx_rsp[1].status, tx_rsp[0].status};
  assign tx_rsp_depth0_o         = tx_rsp[0].depth;
  assign tx_rsp_depth1_o         = tx_rsp[1].depth;
  assign tx_rsp_cause0_o         = tx_rsp[0].cause;
  assign tx_rsp_cause1_o         = tx_rsp[1].cause;
  assign tx_rsp_code0_o          = tx_rsp[0].code;
  assign tx_rsp_code1_o          = tx_rsp[1].code;
  assign tx_rsp_conflict_valid_o = {tx_rsp[1].conflict_valid, tx_rsp[0].conflict_valid};
  assign tx_rsp_conflict_addr0_o = tx_rsp[0].conflict_addr;
  assign tx_rsp_conflict_addr1_o = tx_rsp[1].conflict_addr;
  assign tx_rsp_retry0_o         = tx_rsp[0].retry;
  assign tx_rsp_retry1_o         = tx_rsp[1].retry;

  assign abort_thread_o          = {abort_note[1].thread, abort_note[0].thread};
  assign abort_cause0_o          = abort_note[0].cause;
  assign abort_cause1_o          = abort_note[1].cause;

  assign fab_req_op_o            = fab_req.op;
  assign fab_req_id_o            = fab_req.id;
  assign fab_req_gen_o           = fab_req.gen;
  assign fab_req_resend_o        = fab_req.resend;
  assign fab_req_addr_o          = fab_req.addr;

  assign fab_wdat_snoop_o        = fab_wdat.snoop;
  assign fab_wdat_id_o           = fab_wdat.id;
  assign fab_wdat_beat_o         = fab_wdat.beat;
  assign fab_wdat_data_o         = fab_wdat.data;
  assign fab_wdat_poison_o       = fab_wdat.poison;

  assign fab_srsp_op_o           = fab_srsp.op;
  assign fab_srsp_id_o           = fab_srsp.id;

  assign fab_snp.op              = fab_snp_op_e'(fab_snp_op_i);
  assign fab_snp.id              = fab_snp_id_i;
  assign fab_snp.addr            = fab_snp_addr_i;

  assign fab_rsp.op              = fab_rsp_op_e'(fab_rsp_op_i);
  assign fab_rsp.id              = fab_rsp_id_i;
  assign fab_rsp.gen             = fab_rsp_gen_i;

  assign fab_rdat.id             = fab_rdat_id_i;
  assign fab_rdat.gen            = fab_rdat_gen_i;
  assign fab_rdat.exclusive      = fab_rdat_exclusive_i;
  assign fab_rdat.beat           = fab_rdat_beat_i;
  assign fab_rdat.data           = fab_rdat_data_i;
  assign fab_rdat.poison         = fab_rdat_poison_i;

  assign apb_req.psel            = apb_psel_i;
  assign apb_req.penable         = apb_penable_i;
  assign apb_req.pwrite          = apb_pwrite_i;
  assign apb_req.paddr           = apb_paddr_i;
  assign apb_req.pwdata          = apb_pwdata_i;
  assign apb_pready_o            = apb_rsp.pready;
  assign apb_prdata_o            = apb_rsp.prdata;
  assign apb_pslverr_o           = apb_rsp.pslverr;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  stv_top #(
      .Cfg(StvDefaultCfg)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ld_req_valid_i   (ld_req_valid_i),
      .ld_req_ready_o   (ld_req_ready_o),
      .ld_req_i         (ld_req),
      .ld_rsp_valid_o   (ld_rsp_valid_o),
      .ld_rsp_o         (ld_rsp),
      .st_req_valid_i   (st_req_valid_i),
      .st_req_ready_o   (st_req_ready_o),
      .st_req_i         (st_req),
      .tx_rsp_valid_o   (tx_rsp_valid_o),
      .tx_rsp_o         (tx_rsp),
      .abort_valid_o    (abort_valid_o),
      .abort_o          (abort_note),
      .fab_reset_o      (fab_reset_o),
      .fab_req_valid_o  (fab_req_valid_o),
      .fab_req_o        (fab_req),
      .fab_req_credit_i (fab_req_credit_i),
      .fab_wdat_valid_o (fab_wdat_valid_o),
      .fab_wdat_o       (fab_wdat),
      .fab_wdat_credit_i(fab_wdat_credit_i),
      .fab_srsp_valid_o (fab_srsp_valid_o),
      .fab_srsp_o       (fab_srsp),
      .fab_srsp_credit_i(fab_srsp_credit_i),
      .fab_snp_valid_i  (fab_snp_valid_i),
      .fab_snp_i        (fab_snp),
      .fab_snp_credit_o (fab_snp_credit_o),
      .fab_rsp_valid_i  (fab_rsp_valid_i),
      .fab_rsp_i        (fab_rsp),
      .fab_rdat_valid_i (fab_rdat_valid_i),
      .fab_rdat_i       (fab_rdat),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .irq_o            (irq_o)
  );

  // ===========================================================================
  // Layout self-test
  // ===========================================================================
  assign lb_ld_req0_o    = ld_req[0];
  assign lb_st_req_o     = st_req;
  assign lb_rdat_o       = fab_rdat;
  assign lb_snp_o        = fab_snp;
  assign lb_widths_o[0]  = $bits(load_req_t);
  assign lb_widths_o[1]  = $bits(load_rsp_t);
  assign lb_widths_o[2]  = $bits(store_req_t);
  assign lb_widths_o[3]  = $bits(tx_rsp_t);
  assign lb_widths_o[4]  = $bits(abort_note_t);
  assign lb_widths_o[5]  = $bits(fab_req_t);
  assign lb_widths_o[6]  = $bits(fab_wdat_t);
  assign lb_widths_o[7]  = $bits(fab_snp_t);
  assign lb_widths_o[8]  = $bits(fab_srsp_t);
  assign lb_widths_o[9]  = $bits(fab_rsp_t);
  assign lb_widths_o[10] = $bits(fab_rdat_t);
  assign lb_widths_o[11] = $bits(apb_req_t);
  assign lb_widths_o[12] = $bits(apb_rsp_t);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Sampled on the clock while reset is held, because reset is asynchronous.
  a_reset_ready_low :
  assert property (@(posedge clk_i) !rst_ni |-> (ld_req_ready_o == '0) && (st_req_ready_o == '0))
  else $error("ready asserted during reset");

  a_reset_fabric :
  assert property (@(posedge clk_i) !rst_ni |-> fab_reset_o && !fab_snp_credit_o)
  else $error("fabric port active during reset");

  a_reset_pready :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp.pready)
  else $error("PREADY high during reset");

  a_reset_no_traffic :
  assert property (@(posedge clk_i) !rst_ni |->
      !fab_req_valid_o && !fab_wdat_valid_o && !fab_srsp_valid_o)
  else $error("fabric transfer during reset");


  // ===========================================================================
  // Test plan cover points
  // ===========================================================================

  logic [1:0] commit_point;
  logic [1:0] load_status_seen[5];

  assign commit_point[0] = tx_rsp_valid_o[0] && tx_rsp_op0_o == 3'd2 && !tx_rsp_status_o[0];
  assign commit_point[1] = tx_rsp_valid_o[1] && tx_rsp_op1_o == 3'd2 && !tx_rsp_status_o[1];

  for (genvar status = 1; status < 5; status++) begin : gen_load_status
    assign load_status_seen[status][0] = ld_rsp_valid_o[0] && ld_rsp_status0_o == 3'(status);
    assign load_status_seen[status][1] = ld_rsp_valid_o[1] && ld_rsp_status1_o == 3'(status);

    c_load_status :
    cover property (@(posedge clk_i) disable iff (!rst_ni) |load_status_seen[status]);
  end

  for (genvar cause = 1; cause < 10; cause++) begin : gen_abort_cause
    c_abort_cause :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        (abort_valid_o[0] && abort_cause0_o == 4'(cause)) ||
        (abort_valid_o[1] && abort_cause1_o == 4'(cause)));
  end

  c_snoop_at_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fab_snp_valid_i && |commit_point);

  c_both_threads_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_valid_o == 2'b11);

  c_both_ports_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ld_rsp_valid_o == 2'b11 && ld_rsp_status0_o == 3'd0 && ld_rsp_status1_o == 3'd0);

  c_snoop_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fab_srsp_valid_o && fab_srsp_op_o == 2'd2);

  c_snoop_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fab_wdat_valid_o && fab_wdat_snoop_o);

  c_writeback_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fab_req_valid_o && fab_req_op_o == 4'd3);

  c_clean_copy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fab_req_valid_o && fab_req_op_o == 4'd4);

  c_keep_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fab_req_valid_o && fab_req_op_o == 4'd5);

  c_token_acquire :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fab_req_valid_o && fab_req_op_o == 4'd6);

  c_resend :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fab_req_valid_o && fab_req_resend_o);

  c_poison_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fab_wdat_valid_o && |fab_wdat_poison_o);

endmodule
