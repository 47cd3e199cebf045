// =============================================================================
// tb_gate.sv : reset and load-miss test of the layout build netlist
// =============================================================================

`timescale 1ns / 1ps

// Struct ports are driven as flat vectors with the field positions of the
// interface document, because the synthesized netlist has no struct types.
// The register values expected below are those of the layout configuration.
module tb_gate;

  localparam int unsigned LoadReqBits = 53;
  localparam int unsigned LoadRspBits = 74;
  localparam int unsigned StoreReqBits = 129;
  localparam int unsigned TxRspBits = 68;
  localparam int unsigned AbortBits = 5;
  localparam int unsigned FabReqBits = 50;
  localparam int unsigned FabWdatBits = 268;
  localparam int unsigned FabSnpBits = 45;
  localparam int unsigned FabSrspBits = 8;
  localparam int unsigned FabRspBits = 9;
  localparam int unsigned FabRdatBits = 269;
  localparam int unsigned ApbReqBits = 47;
  localparam int unsigned ApbRspBits = 34;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned IdleCycles = 64;
  localparam int unsigned WaitCycles = 400;

  // Register map and reset values
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegScrubInterval = 12'h00C;
  localparam logic [11:0] RegFabTimeout = 12'h010;
  localparam logic [31:0] IdValue = 32'h5354_0100;
  localparam logic [31:0] ConfigValue = 32'h0404_0424;
  localparam logic [31:0] CtrlValue = 32'h0000_0001;
  localparam logic [31:0] ScrubIntervalValue = 32'h0000_0400;
  localparam logic [31:0] FabTimeoutValue = 32'h0000_1000;

  // Opcodes and codes
  localparam logic [3:0] ReqRdShared = 4'd0;
  localparam logic [3:0] ReqCompAck = 4'd8;
  localparam logic [1:0] Size4 = 2'd2;
  localparam logic [1:0] Size8 = 2'd3;
  localparam logic [2:0] LoadOk = 3'd0;

  // Test addresses, in one line
  localparam logic [43:0] MissAddr = 44'h0_8000_1048;
  localparam logic [43:0] HitAddr = 44'h0_8000_1060;
  localparam logic [37:0] LineAddr = MissAddr[43:6];

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                     clk;
  logic                     rst_n;

  logic [              1:0] ld_req_valid;
  logic [              1:0] ld_req_ready;
  logic [2*LoadReqBits-1:0] ld_req;
  logic [              1:0] ld_rsp_valid;
  logic [2*LoadRspBits-1:0] ld_rsp;
  logic                     st_req_valid;
  logic [              1:0] st_req_ready;
  logic [ StoreReqBits-1:0] st_req;
  logic [              1:0] tx_rsp_valid;
  logic [  2*TxRspBits-1:0] tx_rsp;
  logic [              1:0] abort_valid;
  logic [  2*AbortBits-1:0] abort_note;
  logic                     fab_reset;
  logic                     fab_req_valid;
  logic [   FabReqBits-1:0] fab_req;
  logic                     fab_req_credit;
  logic                     fab_wdat_valid;
  logic [  FabWdatBits-1:0] fab_wdat;
  logic                     fab_wdat_credit;
  logic                     fab_srsp_valid;
  logic [  FabSrspBits-1:0] fab_srsp;
  logic                     fab_srsp_credit;
  logic                     fab_snp_valid;
  logic [   FabSnpBits-1:0] fab_snp;
  logic                     fab_snp_credit;
  logic                     fab_rsp_valid;
  logic [   FabRspBits-1:0] fab_rsp;
  logic                     fab_rdat_valid;
  logic [  FabRdatBits-1:0] fab_rdat;
  logic [   ApbReqBits-1:0] apb_req;
  logic [   ApbRspBits-1:0] apb_rsp;
  logic                     irq;

  stv_top u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ld_req_valid_i   (ld_req_valid),
      .ld_req_ready_o   (ld_req_ready),
      .ld_req_i         (ld_req),
      .ld_rsp_valid_o   (ld_rsp_valid),
      .ld_rsp_o         (ld_rsp),
      .st_req_valid_i   (st_req_valid),
      .st_req_ready_o   (st_req_ready),
      .st_req_i         (st_req),
      .tx_rsp_valid_o   (tx_rsp_valid),
      .tx_rsp_o         (tx_rsp),
      .abort_valid_o    (abort_valid),
      .abort_o          (abort_note),
      .fab_reset_o      (fab_reset),
      .fab_req_valid_o  (fab_req_valid),
      .fab_req_o        (fab_req),
      .fab_req_credit_i (fab_req_credit),
      .fab_wdat_valid_o (fab_wdat_valid),
      .fab_wdat_o       (fab_wdat),
      .fab_wdat_credit_i(fab_wdat_credit),
      .fab_srsp_valid_o (fab_srsp_valid),
      .fab_srsp_o       (fab_srsp),
      .fab_srsp_credit_i(fab_srsp_credit),
      .fab_snp_valid_i  (fab_snp_valid),
      .fab_snp_i        (fab_snp),
      .fab_snp_credit_o (fab_snp_credit),
      .fab_rsp_valid_i  (fab_rsp_valid),
      .fab_rsp_i        (fab_rsp),
      .fab_rdat_valid_i (fab_rdat_valid),
      .fab_rdat_i       (fab_rdat),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .irq_o            (irq)
  );

  // ===========================================================================
  // Clock and checks
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int errors = 0;

  // Valid, ready and credit outputs, PREADY, PSLVERR and the interrupt
  function automatic logic [17:0] control_outputs();
    return {
      ld_req_ready,
      ld_rsp_valid,
      st_req_ready,
      tx_rsp_valid,
      abort_valid,
      fab_reset,
      fab_req_valid,
      fab_wdat_valid,
      fab_srsp_valid,
      fab_snp_credit,
      apb_rsp[33],
      apb_rsp[0],
      irq
    };
  endfunction

  task automatic fail(input string message);
    if (errors < 20) begin
      $display("ERROR: %0t %s", $time, message);
    end
    errors++;
  endtask

  // Inputs change and outputs are sampled at the falling edge. The outputs
  // are copied to a variable first, because $isunknown of a function result
  // gives wrong answers in Icarus 13.
  task automatic next_cycle();
    logic [17:0] controls;
    @(negedge clk);
    controls = control_outputs();
    if ($isunknown(controls)) begin
      fail($sformatf("control output unknown %b", controls));
    end
  endtask

  // Load cases: fill data, byte k of the line is its index plus a seed
  function automatic logic [7:0] line_byte(input int unsigned index);
    return 8'(index * 8'd7 + 8'h31);
  endfunction

  function automatic logic [FabRdatBits-1:0] rdat_beat(input logic [5:0] id, input logic beat);
    logic [255:0] data;
    for (int unsigned index = 0; index < 32; index++) begin
      data[8*index+:8] = line_byte(32 * int'(beat) + index);
    end
    return {id, 1'b0, 1'b0, beat, data, 4'b0000};
  endfunction

  function automatic logic [63:0] line_word(input logic [5:0] offset, input logic [1:0] size);
    logic [63:0] word = '0;
    for (int unsigned index = 0; index < (1 << size); index++) begin
      word[8*index+:8] = line_byte(int'(offset) + index);
    end
    return word;
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================

  // Every transfer is recorded with the number of the cycle that it ends
  localparam int unsigned Records = 16;

  int unsigned                   cycle = 0;
  int unsigned                   request_count = 0;
  logic        [ FabReqBits-1:0] requests           [Records];
  int unsigned                   response_count = 0;
  logic        [LoadRspBits-1:0] responses          [Records];
  int unsigned                   response_cycles    [Records];
  int unsigned                   accept_cycle = 0;

  always @(posedge clk) begin
    if (fab_req_valid === 1'b1 && request_count < Records) begin
      requests[request_count] = fab_req;
      request_count++;
    end
    if (ld_rsp_valid[0] === 1'b1 && response_count < Records) begin
      responses[response_count] = ld_rsp[LoadRspBits-1:0];
      response_cycles[response_count] = cycle;
      response_count++;
    end
    if (ld_req_valid[0] === 1'b1 && ld_req_ready[0] === 1'b1) begin
      accept_cycle = cycle;
    end
    cycle++;
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  task automatic apb_read(input logic [11:0] offset, input logic [31:0] expected,
                          input string name);
    apb_req = {1'b1, 1'b0, 1'b0, offset, 32'h0};
    next_cycle();
    apb_req = {1'b1, 1'b1, 1'b0, offset, 32'h0};
    #1;
    if (apb_rsp[33] !== 1'b1 || apb_rsp[32:1] !== expected || apb_rsp[0] !== 1'b0) begin
      fail($sformatf(
           "APB %s read %h ready %b error %b, want %h",
           name,
           apb_rsp[32:1],
           apb_rsp[33],
           apb_rsp[0],
           expected
           ));
    end
    next_cycle();
    apb_req = '0;
  endtask

  task automatic load(input logic [5:0] id, input logic [43:0] addr, input logic [1:0] size);
    if (ld_req_ready[0] !== 1'b1) begin
      fail("load port 0 not ready");
    end
    ld_req_valid = 2'b01;
    ld_req = {{LoadReqBits{1'b0}}, 1'b0, id, addr, size};
    next_cycle();
    ld_req_valid = '0;
    ld_req = '0;
  endtask

  task automatic wait_requests(input int unsigned count, input string name);
    int unsigned cycles = 0;
    while (request_count < count && cycles < WaitCycles) begin
      next_cycle();
      cycles++;
    end
    if (request_count < count) begin
      fail($sformatf("%s: no fabric request in %0d cycles", name, WaitCycles));
    end
  endtask

  task automatic wait_responses(input int unsigned count, input string name);
    int unsigned cycles = 0;
    while (response_count < count && cycles < WaitCycles) begin
      next_cycle();
      cycles++;
    end
    if (response_count < count) begin
      fail($sformatf("%s: no load response in %0d cycles", name, WaitCycles));
    end
  endtask

  task automatic check_request(input int unsigned index, input logic [3:0] op, input logic [5:0] id,
                               input string name);
    if (requests[index] !== {op, id, 2'b00, LineAddr}) begin
      fail($sformatf(
           "%s: fabric request %h, want %h", name, requests[index], {op, id, 2'b00, LineAddr}));
    end
  endtask

  task automatic check_response(input int unsigned index, input logic [5:0] id,
                                input logic [63:0] data, input string name);
    if (responses[index] !== {1'b0, id, data, LoadOk}) begin
      fail($sformatf(
           "%s: load response %h, want %h", name, responses[index], {1'b0, id, data, LoadOk}));
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  logic [5:0] miss_id;
  int unsigned snoop_credits;

  initial begin
    ld_req_valid = '0;
    ld_req = '0;
    st_req_valid = 1'b0;
    st_req = '0;
    fab_req_credit = 1'b0;
    fab_wdat_credit = 1'b0;
    fab_srsp_credit = 1'b0;
    fab_snp_valid = 1'b0;
    fab_snp = '0;
    fab_rsp_valid = 1'b0;
    fab_rsp = '0;
    fab_rdat_valid = 1'b0;
    fab_rdat = '0;
    apb_req = '0;

    // Reset from unknown state. rst_n falls after time zero so that the
    // asynchronous reset sees an edge in every simulator.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (ResetCycles) begin
      next_cycle();
    end
    if (control_outputs() !== {2'b00, 2'b00, 2'b00, 2'b00, 2'b00, 5'b10000, 2'b00, 1'b0}) begin
      fail($sformatf("outputs in reset %b", control_outputs()));
    end
    rst_n = 1'b1;

    // E1 and E2, then the first cycle after reset
    next_cycle();
    next_cycle();
    if (ld_req_ready !== 2'b11 || st_req_ready !== 2'b11 || apb_rsp[33] !== 1'b1) begin
      fail("not ready in the first cycle after reset");
    end
    snoop_credits = 0;
    repeat (IdleCycles) begin
      if (fab_snp_credit === 1'b1) begin
        snoop_credits++;
      end
      next_cycle();
    end
    if (fab_reset !== 1'b0 || snoop_credits != 4 || request_count != 0) begin
      fail($sformatf(
           "fab_reset %b, %0d snoop credits, %0d requests", fab_reset, snoop_credits, request_count
           ));
    end
    $display("gate: reset done, %0d snoop credits, %0d errors", snoop_credits, errors);

    // Reset values through APB
    apb_read(RegId, IdValue, "ID");
    apb_read(RegConfig, ConfigValue, "CONFIG");
    apb_read(RegCtrl, CtrlValue, "CTRL");
    apb_read(RegScrubInterval, ScrubIntervalValue, "SCRUB_INTERVAL");
    apb_read(RegFabTimeout, FabTimeoutValue, "FAB_TIMEOUT");

    // Load miss, filled with GRANT_S, beat 1 first
    fab_req_credit = 1'b1;
    next_cycle();
    next_cycle();
    fab_req_credit = 1'b0;
    load(6'd5, MissAddr, Size8);
    wait_requests(1, "RD_SHARED");
    miss_id = requests[0][45:40];
    check_request(0, ReqRdShared, miss_id, "RD_SHARED");
    fab_rdat_valid = 1'b1;
    fab_rdat = rdat_beat(miss_id, 1'b1);
    next_cycle();
    fab_rdat = rdat_beat(miss_id, 1'b0);
    next_cycle();
    fab_rdat_valid = 1'b0;
    fab_rdat = '0;
    wait_responses(1, "load miss");
    check_response(0, 6'd5, line_word(MissAddr[5:0], Size8), "load miss");
    $display("gate: load miss on MSHR id %0d answered %0d cycles after acceptance", miss_id,
             response_cycles[0] - accept_cycle);
    wait_requests(2, "COMP_ACK");
    check_request(1, ReqCompAck, miss_id, "COMP_ACK");

    // Load hit on the installed line, three cycles after acceptance
    repeat (8) begin
      next_cycle();
    end
    load(6'd6, HitAddr, Size4);
    wait_responses(2, "load hit");
    check_response(1, 6'd6, line_word(HitAddr[5:0], Size4), "load hit");
    $display("gate: load hit answered %0d cycles after acceptance",
             response_cycles[1] - accept_cycle);
    if (response_cycles[1] != accept_cycle + 3) begin
      fail($sformatf(
           "load hit answered %0d cycles after acceptance", response_cycles[1] - accept_cycle));
    end

    repeat (IdleCycles) begin
      next_cycle();
    end
    if (request_count != 2 || response_count != 2) begin
      fail($sformatf(
           "%0d fabric requests and %0d load responses, want 2 and 2", request_count, response_count
           ));
    end
    if (errors != 0) begin
      $display("FAIL gate (%0d errors)", errors);
      $fatal(1);
    end
    $display("PASS gate");
    $finish;
  end

endmodule
