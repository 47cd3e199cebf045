// =============================================================================
// tb_ras.sv : Register block against the register map
// =============================================================================

// Every checker counts into one error total.
// verilator lint_off MULTIDRIVENPROC
module tb_ras;
  import stv_pkg::*;

  localparam stv_cfg_t Cfg = StvDefaultCfg;

  // ===========================================================================
  // Clock, reset and design under test
  // ===========================================================================

  logic                            clk;
  logic                            rst_n;
  int                              errors;
  apb_req_t                        apb_req;
  apb_rsp_t                        apb_rsp;
  logic                            irq;
  logic        [   ErrSources-1:0] err_valid;
  err_event_t  [   ErrSources-1:0] err;
  tm_event_t                       tm_event;
  logic                            retry_sent;
  ras_ctrl_t                       ras_ctrl;
  logic                            inject_valid;
  inject_cmd_t                     inject;
  logic        [InjectTargets-1:0] inject_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  stv_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .irq_o         (irq),
      .err_valid_i   (err_valid),
      .err_i         (err),
      .tm_event_i    (tm_event),
      .retry_sent_i  (retry_sent),
      .ras_ctrl_o    (ras_ctrl),
      .inject_valid_o(inject_valid),
      .inject_o      (inject),
      .inject_done_i (inject_done)
  );

  // ===========================================================================
  // APB master
  // ===========================================================================

  task automatic apb_access(logic write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = wdata;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(posedge clk);
    while (!apb_rsp.pready) @(posedge clk);
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(negedge clk);
    apb_req = '0;
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, string name);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(1'b0, addr, '0, rdata, slverr);
    if (slverr || rdata != value) begin
      $error("%s (0x%03h): read 0x%08h slverr %0d, expected 0x%08h", name, addr, rdata, slverr,
             value);
      errors++;
    end
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] value);
    // A write returns no data
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] rdata;
    // verilator lint_on UNUSEDSIGNAL
    logic        slverr;
    apb_access(1'b1, addr, value, rdata, slverr);
    if (slverr) begin
      $error("write 0x%03h: unexpected PSLVERR", addr);
      errors++;
    end
  endtask

  task automatic expect_error(logic write, logic [11:0] addr);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(write, addr, 32'hFFFF_FFFF, rdata, slverr);
    if (!slverr || rdata != '0) begin
      $error("0x%03h: PSLVERR %0d data 0x%08h on an unmapped access", addr, slverr, rdata);
      errors++;
    end
  endtask

  // ===========================================================================
  // Event drivers
  // ===========================================================================

  task automatic pulse_errors(logic [ErrSources-1:0] valid, err_event_t events[ErrSources]);
    @(negedge clk);
    err_valid = valid;
    for (int source = 0; source < ErrSources; source++) begin
      err[source] = events[source];
    end
    @(negedge clk);
    err_valid = '0;
  endtask

  // The source index only reaches the seven event slots.
  // verilator lint_off UNUSEDSIGNAL
  task automatic pulse_error(int unsigned source, err_class_e cls, err_unit_e unit, paddr_t addr,
                             logic [7:0] syndrome);
    err_event_t events[ErrSources];
    logic [ErrSources-1:0] valid;
    foreach (events[index]) events[index] = '0;
    valid = '0;
    valid[source] = 1'b1;
    events[source] = '{
        cls: cls,
        unit: unit,
        addr_valid: cls != ERR_SIG_PARITY,
        addr: addr,
        syndrome: syndrome,
        set: '0,
        way: '0
    };
    pulse_errors(valid, events);
  endtask
  // verilator lint_on UNUSEDSIGNAL

  task automatic pulse_tm(tm_event_t event_value, logic retry);
    @(negedge clk);
    tm_event   = event_value;
    retry_sent = retry;
    @(negedge clk);
    tm_event   = '0;
    retry_sent = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegScrub = 12'h00C;
  localparam logic [11:0] RegFabTimeout = 12'h010;
  localparam logic [11:0] RegErrStatus = 12'h020;
  localparam logic [11:0] RegErrAddrLo = 12'h024;
  localparam logic [11:0] RegErrAddrHi = 12'h028;
  localparam logic [11:0] RegErrOverflow = 12'h02C;
  localparam logic [11:0] RegIrqStatus = 12'h030;
  localparam logic [11:0] RegIrqEnable = 12'h034;
  localparam logic [11:0] RegInjCtrl = 12'h040;
  localparam logic [11:0] RegInjPos = 12'h044;
  localparam logic [11:0] RegCntCommit0 = 12'h280;
  localparam logic [11:0] RegCntCommit1 = 12'h284;
  localparam logic [11:0] RegCntSigHit0 = 12'h288;
  localparam logic [11:0] RegCntSigHit1 = 12'h28C;
  localparam logic [11:0] RegCntRetrySent = 12'h290;
  localparam logic [11:0] RegCntTokenAcq = 12'h294;

  function automatic logic [11:0] cnt_err(int cls);
    return 12'(12'h100 + 4 * cls);
  endfunction

  function automatic logic [11:0] cnt_abort(int thread, int cause);
    return 12'((thread == 0 ? 32'h200 : 32'h240) + 4 * cause);
  endfunction

  task automatic test_reset_values();
    expect_read(RegId, 32'h5354_0100, "ID");
    expect_read(RegConfig, 32'h1020_1037, "CONFIG");
    expect_read(RegCtrl, 32'h0000_0001, "CTRL");
    expect_read(RegScrub, 32'h0000_0400, "SCRUB_INTERVAL");
    expect_read(RegFabTimeout, 32'h0000_1000, "FAB_TIMEOUT");
    expect_read(RegErrStatus, '0, "ERR_STATUS");
    expect_read(RegErrOverflow, '0, "ERR_OVERFLOW");
    expect_read(RegIrqStatus, '0, "IRQ_STATUS");
    expect_read(RegIrqEnable, '0, "IRQ_ENABLE");
    expect_read(RegInjCtrl, 32'h0000_F000, "INJ_CTRL");
    expect_read(RegInjPos, '0, "INJ_POS");
    for (int cls = 1; cls <= 11; cls++) expect_read(cnt_err(cls), '0, "CNT_ERR");
    for (int cause = 1; cause <= 9; cause++) begin
      expect_read(cnt_abort(0, cause), '0, "CNT_ABORT0");
      expect_read(cnt_abort(1, cause), '0, "CNT_ABORT1");
    end
    if (ras_ctrl.scrub_enable != 1'b1 || ras_ctrl.scrub_interval != 16'h0400 ||
        ras_ctrl.fab_timeout != 16'h1000) begin
      $error("ras_ctrl does not hold the reset values");
      errors++;
    end
  endtask

  task automatic test_unmapped();
    logic [11:0] holes[10] = '{
        12'h014,
        12'h01C,
        12'h038,
        12'h048,
        12'h100,
        12'h130,
        12'h200,
        12'h240,
        12'h298,
        12'hFFC
    };
    foreach (holes[index]) begin
      expect_error(1'b0, holes[index]);
      expect_error(1'b1, holes[index]);
    end
    expect_error(1'b0, 12'h002);
    expect_error(1'b1, 12'h00A);
    expect_read(RegCtrl, 32'h0000_0001, "CTRL after a misaligned write");
  endtask

  task automatic test_control();
    write_reg(RegCtrl, 32'hFFFF_FFFC);
    expect_read(RegCtrl, '0, "CTRL cleared");
    write_reg(RegScrub, 32'hABCD_1234);
    expect_read(RegScrub, 32'h0000_1234, "SCRUB_INTERVAL");
    write_reg(RegFabTimeout, 32'h0000_0077);
    expect_read(RegFabTimeout, 32'h0000_0077, "FAB_TIMEOUT");
    if (ras_ctrl.scrub_enable || ras_ctrl.scrub_interval != 16'h1234 ||
        ras_ctrl.fab_timeout != 16'h0077) begin
      $error("ras_ctrl does not follow the registers");
      errors++;
    end
    write_reg(RegId, 32'h0);
    expect_read(RegId, 32'h5354_0100, "ID after a write");
    write_reg(RegCtrl, 32'h1);
  endtask

  task automatic test_error_log();
    err_event_t events[ErrSources];
    logic [ErrSources-1:0] valid;

    // Poison is counted but never logged
    pulse_error(ErrSrcMshr, ERR_DATA_POISON, UNIT_MSHR, 44'h123_4567_8000, 8'h00);
    expect_read(RegErrStatus, '0, "poison not logged");
    expect_read(cnt_err(3), 32'd1, "CNT_ERR_DATA_POISON");

    pulse_error(ErrSrcData, ERR_DATA_CE, UNIT_DATA, 44'hABC_1234_5678, 8'h1F);
    expect_read(RegErrStatus, 32'h001F_0215, "ERR_STATUS first CE");
    expect_read(RegErrAddrLo, 32'h1234_5678, "ERR_ADDR_LO");
    expect_read(RegErrAddrHi, 32'h0000_0ABC, "ERR_ADDR_HI");
    pulse_error(ErrSrcFab, ERR_FAB_FATAL, UNIT_FAB, 44'h0, 8'h00);
    expect_read(RegErrStatus, 32'h001F_0215, "ERR_STATUS keeps the first");
    expect_read(RegErrOverflow, 32'd1, "ERR_OVERFLOW");
    expect_read(cnt_err(1), 32'd1, "CNT_ERR_DATA_CE");
    expect_read(cnt_err(9), 32'd1, "CNT_ERR_FAB_FATAL");

    write_reg(RegErrStatus, 32'h1);
    expect_read(RegErrStatus, '0, "ERR_STATUS cleared");
    expect_read(RegErrOverflow, '0, "ERR_OVERFLOW cleared");

    // Two in one cycle: the lower unit code is captured
    foreach (events[index]) events[index] = '0;
    valid = '0;
    valid[ErrSrcTag] = 1'b1;
    valid[ErrSrcSig] = 1'b1;
    events[ErrSrcTag] = '{
        cls: ERR_TAG_FATAL,
        addr_valid: 1'b1,
        unit: UNIT_TAG,
        addr: 44'h40,
        syndrome: 8'h0,
        set: '0,
        way: '0
    };
    events[ErrSrcSig] = '{
        cls: ERR_SIG_PARITY,
        addr_valid: 1'b0,
        unit: UNIT_SIG,
        addr: 44'h0,
        syndrome: 8'h0,
        set: '0,
        way: '0
    };
    pulse_errors(valid, events);
    expect_read(RegErrStatus, 32'h0000_0157, "ERR_STATUS tag fatal");
    expect_read(RegErrOverflow, 32'd1, "ERR_OVERFLOW same cycle");
    write_reg(RegErrStatus, 32'h1);

    // A signature error has no address
    pulse_error(ErrSrcSig, ERR_SIG_PARITY, UNIT_SIG, 44'h0, 8'h00);
    expect_read(RegErrStatus, 32'h0000_0471, "ERR_STATUS signature");
    expect_read(RegErrAddrLo, '0, "ERR_ADDR_LO unknown");
    write_reg(RegErrStatus, 32'h1);

    // A state-word error carries its set and way
    foreach (events[index]) events[index] = '0;
    valid = '0;
    valid[ErrSrcTxs] = 1'b1;
    events[ErrSrcTxs] = '{
        cls: ERR_STATE_PARITY,
        addr_valid: 1'b1,
        unit: UNIT_TXS,
        addr: 44'h1_2345_6740,
        syndrome: 8'h5A,
        set: 7'h5D,
        way: 3'h6
    };
    pulse_errors(valid, events);
    expect_read(RegErrStatus, 32'h5D00_6365, "ERR_STATUS state word");
    expect_read(RegErrAddrLo, 32'h2345_6740, "ERR_ADDR_LO state word");
    write_reg(RegErrStatus, 32'h1);
  endtask

  task automatic test_counters();
    tm_event_t value;
    value = '0;
    value.commit = 2'b11;
    pulse_tm(value, 1'b1);
    value = '0;
    value.aborted = 2'b10;
    value.cause1 = CAUSE_CONFLICT_EXT;
    value.signature_abort = 2'b10;
    value.token_acquired = 1'b1;
    pulse_tm(value, 1'b0);
    value = '0;
    value.aborted = 2'b01;
    value.cause0 = CAUSE_EXPLICIT;
    pulse_tm(value, 1'b0);
    expect_read(RegCntCommit0, 32'd1, "CNT_COMMIT0");
    expect_read(RegCntCommit1, 32'd1, "CNT_COMMIT1");
    expect_read(RegCntSigHit0, 32'd0, "CNT_SIG_HIT0");
    expect_read(RegCntSigHit1, 32'd1, "CNT_SIG_HIT1");
    expect_read(RegCntRetrySent, 32'd1, "CNT_RETRY_SENT");
    expect_read(RegCntTokenAcq, 32'd1, "CNT_TOKEN_ACQ");
    expect_read(cnt_abort(1, 4), 32'd1, "CNT_ABORT1_CONFLICT_EXT");
    expect_read(cnt_abort(0, 9), 32'd1, "CNT_ABORT0_EXPLICIT");
    expect_read(cnt_abort(0, 4), 32'd0, "CNT_ABORT0_CONFLICT_EXT");

    // Three sources of one class in one cycle count three
    begin
      err_event_t events[ErrSources];
      foreach (events[index])
      events[index] = '{
          cls: ERR_DATA_CE,
          addr_valid: 1'b1,
          unit: UNIT_DATA,
          addr: 44'h8,
          syndrome: 8'h3,
          set: '0,
          way: '0
      };
      pulse_errors(7'b0010110, events);
    end
    expect_read(cnt_err(1), 32'd4, "CNT_ERR_DATA_CE three at once");

    write_reg(RegCtrl, 32'h3);
    expect_read(RegCntCommit0, '0, "CNT_COMMIT0 cleared");
    expect_read(cnt_err(1), '0, "CNT_ERR_DATA_CE cleared");
    expect_read(RegCtrl, 32'h1, "CNT_CLEAR reads zero");
    write_reg(RegErrStatus, 32'h1);
  endtask

  // One event in a cycle and two in the next are all counted. The read in
  // the cycle after the first event returns the count from before it.
  task automatic test_counter_timing();
    logic [31:0] rdata;
    err_event_t value;
    tm_event_t tm_value;
    value = '{
        cls: ERR_DATA_CE,
        unit: UNIT_DATA,
        addr_valid: 1'b1,
        addr: 44'h8,
        syndrome: 8'h3,
        set: '0,
        way: '0
    };
    write_reg(RegCtrl, 32'h3);

    @(negedge clk);
    err_valid = '0;
    err_valid[ErrSrcData] = 1'b1;
    err[ErrSrcData] = value;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b0;
    apb_req.paddr = cnt_err(1);
    @(negedge clk);
    err_valid[ErrSrcTxs] = 1'b1;
    err[ErrSrcTxs] = value;
    apb_req.penable = 1'b1;
    @(posedge clk);
    rdata = apb_rsp.prdata;
    @(negedge clk);
    err_valid = '0;
    apb_req   = '0;
    if (rdata != 32'd0) begin
      $error("CNT_ERR_DATA_CE read in the cycle after the event: 0x%08h, expected 0", rdata);
      errors++;
    end
    expect_read(cnt_err(1), 32'd3, "CNT_ERR_DATA_CE after events in consecutive cycles");

    // Both sources of an SRSP_RETRY in one cycle
    tm_value = '0;
    tm_value.retry_sent = 1'b1;
    pulse_tm(tm_value, 1'b1);
    expect_read(RegCntRetrySent, 32'd2, "CNT_RETRY_SENT from both sources in one cycle");

    write_reg(RegCtrl, 32'h3);
    write_reg(RegErrStatus, 32'h1);
    write_reg(RegIrqStatus, 32'hFF);
  endtask

  task automatic test_interrupts();
    write_reg(RegIrqStatus, 32'hFF);
    write_reg(RegIrqEnable, 32'h01);
    pulse_error(ErrSrcTxs, ERR_STATE_PARITY, UNIT_TXS, 44'h80, 8'h0);
    expect_read(RegIrqStatus, 32'h04, "IRQ_STATUS parity");
    if (irq) begin
      $error("irq raised for a disabled bit");
      errors++;
    end
    pulse_error(ErrSrcData, ERR_DATA_CE, UNIT_DATA, 44'h88, 8'h7);
    expect_read(RegIrqStatus, 32'h45, "IRQ_STATUS CE and log overflow");
    if (!irq) begin
      $error("irq low with CE set and enabled");
      errors++;
    end
    write_reg(RegIrqStatus, 32'h01);
    repeat (2) @(posedge clk);
    if (irq) begin
      $error("irq still high after the W1C");
      errors++;
    end
    expect_read(RegIrqStatus, 32'h44, "IRQ_STATUS after W1C");
    write_reg(RegIrqStatus, 32'hFF);
    write_reg(RegIrqEnable, 32'h00);
    write_reg(RegErrStatus, 32'h1);
  endtask

  task automatic test_injection();
    write_reg(RegInjPos, 32'h0041_0005);
    write_reg(RegInjCtrl, 32'h0000_F241);
    if (!inject_valid || inject.target != INJ_SIG || inject.bits != 2'b10 || inject.pos0 != 7'd5 ||
        inject.pos1 != 7'h41 || inject.copies != 4'hF) begin
      $error("injection command 0x%0h", inject);
      errors++;
    end
    expect_read(RegInjCtrl, 32'h0000_F241, "INJ_CTRL armed");

    // Another target's done leaves it armed
    @(negedge clk);
    inject_done[INJ_VB] = 1'b1;
    @(negedge clk);
    inject_done[INJ_VB] = 1'b0;
    if (!inject_valid) begin
      $error("injection dropped on another target's done");
      errors++;
    end
    @(negedge clk);
    inject_done[INJ_SIG] = 1'b1;
    @(negedge clk);
    inject_done[INJ_SIG] = 1'b0;
    if (inject_valid) begin
      $error("injection still armed after its done");
      errors++;
    end
    expect_read(RegInjCtrl, 32'h0000_F240, "INJ_CTRL disarmed");
    expect_read(RegIrqStatus, 32'h80, "IRQ_STATUS INJ_DONE");
    write_reg(RegIrqStatus, 32'h80);

    // A target that names no array never arms
    write_reg(RegInjCtrl, 32'h0000_0071);
    if (inject_valid) begin
      $error("target 7 armed");
      errors++;
    end
    write_reg(RegInjCtrl, 32'h0000_0011);
    write_reg(RegInjCtrl, 32'h0000_0010);
    if (inject_valid) begin
      $error("ARM clear did not disarm");
      errors++;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors = 0;
    apb_req = '0;
    err_valid = '0;
    err = '0;
    tm_event = '0;
    retry_sent = 1'b0;
    inject_done = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (apb_rsp.pready || apb_rsp.prdata != '0 || apb_rsp.pslverr || irq || inject_valid) begin
      $error("outputs not quiet in reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (!apb_rsp.pready) begin
      $error("PREADY low after reset");
      errors++;
    end

    test_reset_values();
    test_unmapped();
    test_control();
    test_error_log();
    test_counters();
    test_counter_timing();
    test_interrupts();
    test_injection();

    if (errors == 0) begin
      $display("PASS tb_ras");
    end else begin
      $display("FAIL tb_ras: %0d errors", errors);
    end
    $finish;
  end

endmodule
// verilator lint_on MULTIDRIVENPROC
