// =============================================================================
// stv_ras.sv : APB registers, error log and injection
// =============================================================================

module stv_ras
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg       = StvDefaultCfg,
    parameter type      apb_req_t = stv_pkg::apb_req_t,
    parameter type      apb_rsp_t = stv_pkg::apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    // Events
    input logic       [ErrSources-1:0] err_valid_i,
    input err_event_t [ErrSources-1:0] err_i,
    input tm_event_t                   tm_event_i,
    input logic                        retry_sent_i,

    // Control and injection
    output ras_ctrl_t                       ras_ctrl_o,
    output logic                            inject_valid_o,
    output inject_cmd_t                     inject_o,
    input  logic        [InjectTargets-1:0] inject_done_i
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int unsigned WordAddrBits = ApbAddrBits - 2;

  typedef logic [WordAddrBits-1:0] word_addr_t;

  localparam word_addr_t AddrId = word_addr_t'('h000 >> 2);
  localparam word_addr_t AddrConfig = word_addr_t'('h004 >> 2);
  localparam word_addr_t AddrCtrl = word_addr_t'('h008 >> 2);
  localparam word_addr_t AddrScrub = word_addr_t'('h00C >> 2);
  localparam word_addr_t AddrFabTimeout = word_addr_t'('h010 >> 2);
  localparam word_addr_t AddrErrStatus = word_addr_t'('h020 >> 2);
  localparam word_addr_t AddrErrAddrLo = word_addr_t'('h024 >> 2);
  localparam word_addr_t AddrErrAddrHi = word_addr_t'('h028 >> 2);
  localparam word_addr_t AddrErrOverflow = word_addr_t'('h02C >> 2);
  localparam word_addr_t AddrIrqStatus = word_addr_t'('h030 >> 2);
  localparam word_addr_t AddrIrqEnable = word_addr_t'('h034 >> 2);
  localparam word_addr_t AddrInjCtrl = word_addr_t'('h040 >> 2);
  localparam word_addr_t AddrInjPos = word_addr_t'('h044 >> 2);
  localparam word_addr_t AddrCntErr = word_addr_t'('h100 >> 2);
  localparam word_addr_t AddrCntAbort0 = word_addr_t'('h200 >> 2);
  localparam word_addr_t AddrCntAbort1 = word_addr_t'('h240 >> 2);
  localparam word_addr_t AddrCntCommit0 = word_addr_t'('h280 >> 2);
  localparam word_addr_t AddrCntTokenAcq = word_addr_t'('h294 >> 2);

  localparam logic [31:0] IdValue = 32'h5354_0100;
  localparam logic [31:0] CtrlReset = 32'h0000_0001;
  localparam logic [15:0] ScrubReset = 16'h0400;
  localparam logic [15:0] FabTimeoutReset = 16'h1000;
  localparam logic [3:0] CopiesReset = 4'hF;

  localparam int unsigned ErrClasses = 11;
  localparam int unsigned Causes = 9;

  // Counter file layout
  localparam int unsigned CntErr = 0;
  localparam int unsigned CntAbort0 = CntErr + ErrClasses;
  localparam int unsigned CntAbort1 = CntAbort0 + Causes;
  localparam int unsigned CntCommit0 = CntAbort1 + Causes;
  localparam int unsigned CntCommit1 = CntCommit0 + 1;
  localparam int unsigned CntSigHit0 = CntCommit1 + 1;
  localparam int unsigned CntSigHit1 = CntSigHit0 + 1;
  localparam int unsigned CntRetrySent = CntSigHit1 + 1;
  localparam int unsigned CntTokenAcq = CntRetrySent + 1;
  localparam int unsigned Counters = CntTokenAcq + 1;
  localparam int unsigned CounterBits = $clog2(Counters);
  localparam int unsigned StepBits = $clog2(ErrSources + 1);

  // Interrupt bits
  localparam int unsigned IrqCe = 0;
  localparam int unsigned IrqUe = 1;
  localparam int unsigned IrqParity = 2;
  localparam int unsigned IrqFatal = 3;
  localparam int unsigned IrqTimeout = 4;
  localparam int unsigned IrqPoisonIn = 5;
  localparam int unsigned IrqLogOverflow = 6;
  localparam int unsigned IrqInjDone = 7;
  localparam int unsigned IrqBits = 8;

  localparam logic [31:0] ConfigValue = {
    8'(Cfg.WbEntries), 8'(Cfg.VictimEntries), 8'(Cfg.Mshrs), 4'(way_bits(Cfg)), 4'(set_bits(Cfg))
  };

  // ===========================================================================
  // APB access
  // ===========================================================================

  logic                         access;
  logic                         write;
  word_addr_t                   word_addr;
  logic                         aligned;
  logic                         mapped;
  logic                         counter_hit;
  logic       [CounterBits-1:0] counter_index;
  logic       [           31:0] read_data;
  logic       [           31:0] counter_data;

  // PREADY is the synchronized reset itself. It comes from a flop and rises
  // at the edge that ends reset, which makes the first cycle after it usable.
  assign access = rst_ni && apb_req_i.psel && apb_req_i.penable;
  assign word_addr = apb_req_i.paddr[ApbAddrBits-1:2];
  assign aligned = apb_req_i.paddr[1:0] == 2'b00;

  // Counter decode
  always_comb begin
    counter_hit   = 1'b0;
    counter_index = '0;
    if (word_addr > AddrCntErr && word_addr <= AddrCntErr + word_addr_t'(ErrClasses)) begin
      counter_hit   = 1'b1;
      counter_index = CounterBits'(CntErr) + CounterBits'(word_addr - AddrCntErr - 1'b1);
    end else if (word_addr > AddrCntAbort0 && word_addr <= AddrCntAbort0 + word_addr_t'(Causes)) begin
      counter_hit   = 1'b1;
      counter_index = CounterBits'(CntAbort0) + CounterBits'(word_addr - AddrCntAbort0 - 1'b1);
    end else if (word_addr > AddrCntAbort1 && word_addr <= AddrCntAbort1 + word_addr_t'(Causes)) begin
      counter_hit   = 1'b1;
      counter_index = CounterBits'(CntAbort1) + CounterBits'(word_addr - AddrCntAbort1 - 1'b1);
    end else if (word_addr >= AddrCntCommit0 && word_addr <= AddrCntTokenAcq) begin
      counter_hit   = 1'b1;
      counter_index = CounterBits'(CntCommit0) + CounterBits'(word_addr - AddrCntCommit0);
    end
  end

  always_comb begin
    unique case (word_addr)
      AddrId, AddrConfig, AddrCtrl, AddrScrub, AddrFabTimeout, AddrErrStatus, AddrErrAddrLo,
      AddrErrAddrHi, AddrErrOverflow, AddrIrqStatus, AddrIrqEnable, AddrInjCtrl, AddrInjPos:
      mapped = aligned;
      default: mapped = aligned && counter_hit;
    endcase
  end

  assign write = access && mapped && apb_req_i.pwrite;

  // ===========================================================================
  // Control registers
  // ===========================================================================

  logic        scrub_enable_q;
  logic [15:0] scrub_interval_q;
  logic [15:0] fab_timeout_q;
  logic        counter_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_enable_q   <= CtrlReset[0];
      scrub_interval_q <= ScrubReset;
      fab_timeout_q    <= FabTimeoutReset;
    end else if (write) begin
      unique case (word_addr)
        AddrCtrl:       scrub_enable_q <= apb_req_i.pwdata[0];
        AddrScrub:      scrub_interval_q <= apb_req_i.pwdata[15:0];
        AddrFabTimeout: fab_timeout_q <= apb_req_i.pwdata[15:0];
        default:        ;
      endcase
    end
  end

  assign counter_clear = write && word_addr == AddrCtrl && apb_req_i.pwdata[1];

  assign ras_ctrl_o.scrub_interval = scrub_interval_q;
  assign ras_ctrl_o.scrub_enable = scrub_enable_q;
  assign ras_ctrl_o.fab_timeout = fab_timeout_q;

  // ===========================================================================
  // Error events
  // ===========================================================================

  logic       [ErrSources-1:0] loggable;
  logic       [ErrSources-1:0] first_event;
  logic                        log_capture;
  err_event_t                  log_event;
  logic       [  StepBits-1:0] overflow_step;
  logic       [   IrqBits-1:0] irq_set;
  logic                        inject_done;

  for (genvar source = 0; source < ErrSources; source++) begin : gen_loggable
    assign loggable[source] = err_valid_i[source] && err_i[source].cls != ERR_NONE &&
        err_i[source].cls != ERR_DATA_POISON;
  end

  // The lowest source carries the lowest unit code
  always_comb begin
    first_event = '0;
    log_event   = '0;
    for (int unsigned source = ErrSources; source > 0; source--) begin
      if (loggable[source-1]) begin
        first_event = '0;
        first_event[source-1] = 1'b1;
        log_event = err_i[source-1];
      end
    end
  end

  logic              log_valid_q;
  logic              log_clear;
  err_event_t        log_q;
  logic       [31:0] log_overflow_q;

  assign log_clear   = write && word_addr == AddrErrStatus && apb_req_i.pwdata[0];
  assign log_capture = (!log_valid_q || log_clear) && |loggable;

  always_comb begin
    overflow_step = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      if (loggable[source] && !(log_capture && first_event[source])) begin
        overflow_step = overflow_step + 1'b1;
      end
    end
  end

  logic [32:0] overflow_sum;

  assign overflow_sum = {1'b0, (log_clear ? 32'd0 : log_overflow_q)} + 33'(overflow_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q    <= 1'b0;
      log_q          <= '0;
      log_overflow_q <= '0;
    end else begin
      if (log_clear) begin
        log_valid_q <= 1'b0;
        log_q       <= '0;
      end
      if (log_capture) begin
        log_valid_q <= 1'b1;
        log_q       <= log_event;
      end
      if (log_clear || overflow_step != '0) begin
        log_overflow_q <= overflow_sum[32] ? '1 : overflow_sum[31:0];
      end
    end
  end

  logic       log_addr_valid;
  logic       log_fatal;
  logic       log_data_error;
  logic [7:0] log_syndrome;

  assign log_addr_valid = log_valid_q && log_q.addr_valid;
  assign log_fatal = log_q.cls == ERR_TAG_FATAL || log_q.cls == ERR_FAB_FATAL;
  assign log_data_error = log_q.cls inside {ERR_DATA_CE, ERR_DATA_UE, ERR_VB_UE, ERR_WB_UE};
  assign log_syndrome = log_data_error ? log_q.syndrome : '0;

  // Interrupt sources
  always_comb begin
    irq_set = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      if (err_valid_i[source]) begin
        unique case (err_i[source].cls)
          ERR_DATA_CE:                                      irq_set[IrqCe] = 1'b1;
          ERR_DATA_UE, ERR_VB_UE, ERR_WB_UE:                irq_set[IrqUe] = 1'b1;
          ERR_TAG_PARITY, ERR_STATE_PARITY, ERR_SIG_PARITY: irq_set[IrqParity] = 1'b1;
          ERR_TAG_FATAL, ERR_FAB_FATAL:                     irq_set[IrqFatal] = 1'b1;
          ERR_FAB_TIMEOUT:                                  irq_set[IrqTimeout] = 1'b1;
          ERR_DATA_POISON:                                  irq_set[IrqPoisonIn] = 1'b1;
          default:                                          ;
        endcase
      end
    end
    irq_set[IrqLogOverflow] = overflow_step != '0;
    irq_set[IrqInjDone] = inject_done;
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic               irq_q;
  logic [IrqBits-1:0] irq_clear;

  assign irq_clear = (write && word_addr == AddrIrqStatus) ? apb_req_i.pwdata[IrqBits-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write && word_addr == AddrIrqEnable) begin
        irq_enable_q <= apb_req_i.pwdata[IrqBits-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Injection
  // ===========================================================================

  logic                 inject_arm_q;
  inject_target_e       inject_target_q;
  logic           [1:0] inject_flip_q;
  logic           [3:0] inject_copies_q;
  logic           [6:0] inject_pos0_q;
  logic           [6:0] inject_pos1_q;
  logic                 inject_ctrl_write;
  logic           [2:0] written_target;
  logic                 written_target_valid;

  assign inject_ctrl_write = write && word_addr == AddrInjCtrl;
  assign written_target = apb_req_i.pwdata[6:4];
  assign written_target_valid = written_target >= 3'(INJ_DATA) && written_target <= 3'(INJ_VB);
  assign inject_done = inject_arm_q && int'(inject_target_q) < InjectTargets &&
      inject_done_i[inject_target_q];

  // A target that names no array leaves ARM clear at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_arm_q    <= 1'b0;
      inject_target_q <= INJ_NONE;
      inject_flip_q   <= '0;
      inject_copies_q <= CopiesReset;
      inject_pos0_q   <= '0;
      inject_pos1_q   <= '0;
    end else begin
      if (inject_done) begin
        inject_arm_q <= 1'b0;
      end
      if (inject_ctrl_write) begin
        inject_arm_q    <= apb_req_i.pwdata[0] && written_target_valid;
        inject_target_q <= inject_target_e'(written_target);
        inject_flip_q   <= apb_req_i.pwdata[9:8];
        inject_copies_q <= apb_req_i.pwdata[15:12];
      end
      if (write && word_addr == AddrInjPos) begin
        inject_pos0_q <= apb_req_i.pwdata[6:0];
        inject_pos1_q <= apb_req_i.pwdata[22:16];
      end
    end
  end

  assign inject_valid_o  = inject_arm_q;
  assign inject_o.target = inject_target_q;
  assign inject_o.copies = inject_copies_q;
  assign inject_o.bits   = inject_flip_q;
  assign inject_o.pos0   = inject_pos0_q;
  assign inject_o.pos1   = inject_pos1_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [Counters-1:0][StepBits-1:0] counter_step;

  always_comb begin
    counter_step = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      if (err_valid_i[source] && err_i[source].cls != ERR_NONE &&
          int'(err_i[source].cls) <= ErrClasses) begin
        counter_step[CntErr+int'(err_i[source].cls)-1] =
            counter_step[CntErr+int'(err_i[source].cls)-1] + 1'b1;
      end
    end
    if (tm_event_i.aborted[0] && tm_event_i.cause0 != CAUSE_NONE) begin
      counter_step[CntAbort0+int'(tm_event_i.cause0)-1] = StepBits'(1);
    end
    if (tm_event_i.aborted[1] && tm_event_i.cause1 != CAUSE_NONE) begin
      counter_step[CntAbort1+int'(tm_event_i.cause1)-1] = StepBits'(1);
    end
    counter_step[CntCommit0]   = StepBits'(tm_event_i.commit[0]);
    counter_step[CntCommit1]   = StepBits'(tm_event_i.commit[1]);
    counter_step[CntSigHit0]   = StepBits'(tm_event_i.signature_abort[0]);
    counter_step[CntSigHit1]   = StepBits'(tm_event_i.signature_abort[1]);
    counter_step[CntRetrySent] = StepBits'(retry_sent_i) + StepBits'(tm_event_i.retry_sent);
    counter_step[CntTokenAcq]  = StepBits'(tm_event_i.token_acquired);
  end

  stv_ras_counters #(
      .Counters (Counters),
      .StepBits (StepBits),
      .IndexBits(CounterBits)
  ) u_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (counter_clear),
      .step_i      (counter_step),
      .read_index_i(counter_index),
      .read_data_o (counter_data)
  );

  // ===========================================================================
  // Read data
  // ===========================================================================

  always_comb begin
    read_data = '0;
    unique case (word_addr)
      AddrId:          read_data = IdValue;
      AddrConfig:      read_data = ConfigValue;
      AddrCtrl:        read_data = {31'd0, scrub_enable_q};
      AddrScrub:       read_data = {16'd0, scrub_interval_q};
      AddrFabTimeout:  read_data = {16'd0, fab_timeout_q};
      AddrErrStatus: begin
        read_data[0]     = log_valid_q;
        read_data[1]     = log_valid_q && log_fatal;
        read_data[2]     = log_addr_valid;
        read_data[7:4]   = log_q.cls;
        read_data[10:8]  = log_q.unit;
        read_data[14:12] = log_q.way;
        read_data[23:16] = log_syndrome;
        read_data[30:24] = log_q.set;
      end
      AddrErrAddrLo:   read_data = log_addr_valid ? log_q.addr[31:0] : '0;
      AddrErrAddrHi:   read_data = log_addr_valid ? 32'(log_q.addr[PaddrBits-1:32]) : '0;
      AddrErrOverflow: read_data = log_overflow_q;
      AddrIrqStatus:   read_data = 32'(irq_status_q);
      AddrIrqEnable:   read_data = 32'(irq_enable_q);
      AddrInjCtrl: begin
        read_data[0]     = inject_arm_q;
        read_data[6:4]   = inject_target_q;
        read_data[9:8]   = inject_flip_q;
        read_data[15:12] = inject_copies_q;
      end
      AddrInjPos: begin
        read_data[6:0]   = inject_pos0_q;
        read_data[22:16] = inject_pos1_q;
      end
      default:         read_data = counter_data;
    endcase
  end

  assign apb_rsp_o.pready  = rst_ni;
  assign apb_rsp_o.prdata  = (access && mapped && !apb_req_i.pwrite) ? read_data : '0;
  assign apb_rsp_o.pslverr = access && !mapped;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET

  a_apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);

  a_apb_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));

  a_apb_low_in_reset :
  assert property (@(posedge clk_i)
      !rst_ni |-> !apb_rsp_o.pready && apb_rsp_o.prdata == '0 && !apb_rsp_o.pslverr);

  a_apb_error_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_rsp_o.pslverr |-> apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready);

  // INJ_POS can be rewritten while an injection is armed, and the target
  // then flips the new positions
  a_inject_held_until_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_valid_o && !inject_done && !inject_ctrl_write |=> inject_valid_o && $stable(
      {inject_o.target, inject_o.copies, inject_o.bits}
  ));

  a_inject_pos_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write && word_addr == AddrInjPos) |=> $stable(
      {inject_o.pos0, inject_o.pos1}
  ));

  a_log_holds_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      log_valid_q && !log_clear |=> log_valid_q && $stable(
      log_q
  ));

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
