// =============================================================================
// stv_data.sv : Banked data array, SECDED and scrubber
// =============================================================================

module stv_data
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg              = StvDefaultCfg,
    parameter type      line_read_req_t  = stv_pkg::line_read_req_t,
    parameter type      line_read_rsp_t  = stv_pkg::line_read_rsp_t,
    parameter type      line_write_req_t = stv_pkg::line_write_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Load bank reads
    input  logic   [      1:0]                    ld_bank_valid_i,
    input  logic   [      1:0]                    ld_bank_drop_i,
    input  logic   [      1:0][     BankBits-1:0] ld_bank_i,
    input  logic   [      1:0][row_bits(Cfg)-1:0] ld_row_i,
    input  logic   [      1:0]                    ld_dirty_i,
    input  paddr_t [      1:0]                    ld_addr_i,
    output code_t  [      1:0]                    ld_code_o,
    output logic   [      1:0]                    ld_syndrome_nz_o,
    output logic   [      1:0]                    ld_fix_valid_o,
    output word_t  [      1:0]                    ld_fix_data_o,
    output logic   [      1:0]                    ld_fix_corrected_o,
    output logic   [      1:0]                    ld_fix_uncorrectable_o,
    output logic   [      1:0]                    ld_fix_poison_o,
    input  logic   [      1:0]                    ld_dirty_late_i,
    output logic   [Banks-1:0]                    ld_bank_steal_o,

    // Store data buffer bank access
    input  logic                                    sdb_rd_valid_i,
    input  line_addr_t                              sdb_rd_line_i,
    input  logic       [              BankBits-1:0] sdb_rd_bank_i,
    input  logic       [         row_bits(Cfg)-1:0] sdb_rd_row_i,
    output logic                                    sdb_rd_grant_o,
    output logic                                    sdb_rd_code_valid_o,
    output code_t                                   sdb_rd_code_o,
    input  logic                                    sdb_wr_valid_i,
    input  logic       [              BankBits-1:0] sdb_wr_bank_i,
    input  logic       [         row_bits(Cfg)-1:0] sdb_wr_row_i,
    input  code_t                                   sdb_wr_code_i,
    output logic                                    sdb_wr_grant_o,
    input  sdb_slot_t  [Cfg.StoreBufferEntries-1:0] sdb_slot_i,
    output sdb_slot_t                               line_drain_o,

    // Whole-line reads (MSHR, snoop)
    input  logic           [LineReadPorts-1:0] line_rd_valid_i,
    input  line_read_req_t [LineReadPorts-1:0] line_rd_i,
    output logic           [LineReadPorts-1:0] line_rd_ready_o,
    output logic           [LineReadPorts-1:0] line_rd_rsp_valid_o,
    output line_read_rsp_t [LineReadPorts-1:0] line_rd_rsp_o,

    // Whole-line write (install)
    input  logic            line_wr_valid_i,
    input  line_write_req_t line_wr_i,
    output logic            line_wr_ready_o,
    output logic            line_wr_done_o,

    // Scrubber
    output set_t                          scrub_set_o,
    output way_t                          scrub_way_o,
    input  line_state_t                   scrub_state_i,
    output logic                          scrub_tag_valid_o,
    input  logic                          scrub_tag_ready_i,
    input  logic                          scrub_tag_rsp_valid_i,
    input  line_addr_t                    scrub_tag_addr_i,
    input  logic                          scrub_tag_error_i,
    output line_lock_t                    scrub_lock_o,
    output logic                          scrub_store_wake_o,
    input  line_lock_t    [LockSlots-1:0] mshr_lock_i,
    input  line_lock_t    [LockSlots-1:0] snp_lock_i,
    output logic                          update_valid_o,
    output line_update_t                  update_o,
    output logic                          abort_valid_o,
    output abort_req_t                    abort_o,
    input  thread_state_t [  Threads-1:0] thread_state_i,
    input  flash_t                        flash_i,

    // RAS
    input  ras_ctrl_t   ras_ctrl_i,
    input  logic        inject_valid_i,
    // The tag copy selection does not apply to the banks
    // verilator lint_off UNUSEDSIGNAL
    input  inject_cmd_t inject_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        inject_done_o,
    output logic        err_valid_o,
    output err_event_t  err_o
);

  localparam int unsigned RowBits = row_bits(Cfg);
  localparam int unsigned BankDepth = Cfg.Sets * Cfg.Ways / 2;
  localparam int unsigned LineSlots = LineReadPorts + 1;
  localparam int unsigned SlotScrub = LineReadPorts;
  localparam int unsigned FixSlots = 2 + LineSlots;
  localparam int unsigned EventSources = 4 + LineSlots;
  localparam int unsigned EventInstall = 3 + LineSlots;
  localparam int unsigned EventMerge = 2 + LineSlots;

  typedef logic [RowBits-1:0] row_t;

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic  [Banks-1:0] bank_req;
  logic  [Banks-1:0] bank_we;
  row_t  [Banks-1:0] bank_row;
  code_t [Banks-1:0] bank_wdata;
  code_t [Banks-1:0] bank_wdata_injected;
  code_t [Banks-1:0] bank_rdata;
  logic  [Banks-1:0] bank_written;

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    stv_ram_1rw #(
        .Depth(BankDepth),
        .Width(CodeBits)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_row[b]),
        .wdata_i(bank_wdata_injected[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  assign bank_written = bank_req & bank_we;

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  logic  [LineReadPorts-1:0][   Banks-1:0] line_rd_banks;
  row_t  [LineReadPorts-1:0]               line_rd_row;
  logic  [LineReadPorts-1:0][   Banks-1:0] line_rd_grant;
  logic  [        Banks-1:0]               line_wr_banks;
  row_t                                    line_wr_row;
  code_t [    LineWords-1:0]               line_wr_code;
  logic  [        Banks-1:0]               line_wr_grant;
  logic  [     FixSlots-1:0]               fix_valid;
  logic  [     FixSlots-1:0][BankBits-1:0] fix_bank;
  row_t  [     FixSlots-1:0]               fix_row;
  code_t [     FixSlots-1:0]               fix_code;
  logic  [     FixSlots-1:0]               fix_grant;
  logic                                    scrub_rd_valid;
  logic  [     BankBits-1:0]               scrub_rd_bank;
  row_t                                    scrub_rd_row;
  logic                                    scrub_rd_grant;
  logic                                    sdb_read;
  logic  [     BankBits-1:0]               sdb_read_bank;

  stv_data_sched #(
      .Cfg     (Cfg),
      .FixSlots(FixSlots)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ld_valid_i     (ld_bank_valid_i),
      .ld_bank_i      (ld_bank_i),
      .ld_row_i       (ld_row_i),
      .ld_steal_o     (ld_bank_steal_o),
      .sdb_rd_valid_i (sdb_rd_valid_i),
      .sdb_rd_bank_i  (sdb_rd_bank_i),
      .sdb_rd_row_i   (sdb_rd_row_i),
      .sdb_rd_grant_o (sdb_rd_grant_o),
      .sdb_wr_valid_i (sdb_wr_valid_i),
      .sdb_wr_bank_i  (sdb_wr_bank_i),
      .sdb_wr_row_i   (sdb_wr_row_i),
      .sdb_wr_code_i  (sdb_wr_code_i),
      .sdb_wr_grant_o (sdb_wr_grant_o),
      .sdb_read_o     (sdb_read),
      .sdb_read_bank_o(sdb_read_bank),
      .line_rd_banks_i(line_rd_banks),
      .line_rd_row_i  (line_rd_row),
      .line_rd_grant_o(line_rd_grant),
      .line_wr_banks_i(line_wr_banks),
      .line_wr_row_i  (line_wr_row),
      .line_wr_code_i (line_wr_code),
      .line_wr_grant_o(line_wr_grant),
      .fix_valid_i    (fix_valid),
      .fix_bank_i     (fix_bank),
      .fix_row_i      (fix_row),
      .fix_code_i     (fix_code),
      .fix_grant_o    (fix_grant),
      .scrub_valid_i  (scrub_rd_valid),
      .scrub_bank_i   (scrub_rd_bank),
      .scrub_row_i    (scrub_rd_row),
      .scrub_grant_o  (scrub_rd_grant),
      .bank_req_o     (bank_req),
      .bank_we_o      (bank_we),
      .bank_row_o     (bank_row),
      .bank_wdata_o   (bank_wdata)
  );

  // Store data buffer read data, the cycle after the bank read. A posted
  // read reaches its bank one cycle after its grant, with the line kept.
  logic       [BankBits-1:0] sdb_rd_bank_q;
  line_addr_t                sdb_rd_line_q;
  line_addr_t                sdb_rd_granted_line_q;
  logic                      sdb_rd_valid_q;

  always_ff @(posedge clk_i) begin
    if (sdb_rd_valid_i && sdb_rd_grant_o) begin
      sdb_rd_granted_line_q <= sdb_rd_line_i;
    end
    if (sdb_read) begin
      sdb_rd_bank_q <= sdb_read_bank;
      sdb_rd_line_q <= sdb_rd_valid_i && sdb_rd_grant_o ? sdb_rd_line_i : sdb_rd_granted_line_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sdb_rd_valid_q <= 1'b0;
    end else begin
      sdb_rd_valid_q <= sdb_read;
    end
  end

  assign sdb_rd_code_o = bank_rdata[sdb_rd_bank_q];
  assign sdb_rd_code_valid_o = sdb_rd_valid_q;

  // ===========================================================================
  // Load correction stages
  // ===========================================================================

  logic       [EventSources-1:0] event_valid;
  err_event_t [EventSources-1:0] event_data;
  logic       [EventSources-1:0] event_ready;

  for (genvar p = 0; p < 2; p++) begin : gen_fix
    stv_data_fix #(
        .Cfg(Cfg)
    ) u_fix (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .bank_valid_i       (ld_bank_valid_i[p]),
        .drop_i             (ld_bank_drop_i[p]),
        .bank_i             (ld_bank_i[p]),
        .row_i              (ld_row_i[p]),
        .dirty_i            (ld_dirty_i[p]),
        .addr_i             (ld_addr_i[p]),
        .bank_rdata_i       (bank_rdata),
        .bank_we_i          (bank_written),
        .bank_row_i         (bank_row),
        .code_o             (ld_code_o[p]),
        .syndrome_nz_o      (ld_syndrome_nz_o[p]),
        .fix_valid_o        (ld_fix_valid_o[p]),
        .fix_data_o         (ld_fix_data_o[p]),
        .fix_corrected_o    (ld_fix_corrected_o[p]),
        .fix_uncorrectable_o(ld_fix_uncorrectable_o[p]),
        .fix_poison_o       (ld_fix_poison_o[p]),
        .dirty_late_i       (ld_dirty_late_i[p]),
        .wb_valid_o         (fix_valid[p]),
        .wb_bank_o          (fix_bank[p]),
        .wb_row_o           (fix_row[p]),
        .wb_code_o          (fix_code[p]),
        .wb_grant_i         (fix_grant[p]),
        .event_valid_o      (event_valid[p]),
        .event_o            (event_data[p])
    );
  end

  // The store buffer corrects the word it merges into with its own decoder,
  // and the error is logged from here
  word_t merge_data;
  logic  merge_nonzero;
  logic  merge_corrected;
  logic  merge_uncorrectable;
  logic  merge_poison;

  stv_secded_dec u_merge_dec (
      .code_i            (sdb_rd_code_o),
      .data_o            (merge_data),
      .syndrome_nonzero_o(merge_nonzero),
      .corrected_o       (merge_corrected),
      .uncorrectable_o   (merge_uncorrectable),
      .poison_o          (merge_poison)
  );

  assign event_valid[EventMerge] = sdb_rd_valid_q && (merge_corrected || merge_uncorrectable);
  always_comb begin
    event_data[EventMerge] = '0;
    event_data[EventMerge].cls = merge_corrected ? ERR_DATA_CE : ERR_DATA_UE;
    event_data[EventMerge].unit = UNIT_DATA;
    event_data[EventMerge].addr_valid = 1'b1;
    event_data[EventMerge].addr = {sdb_rd_line_q, sdb_rd_bank_q[BankBits-2:0], 3'b000};
    event_data[EventMerge].syndrome = stv_secded_pkg::check_bits(sdb_rd_code_o[WordBits-1:0]) ^
        sdb_rd_code_o[CodeBits-1:WordBits];
  end

  // ===========================================================================
  // Whole-line reads and write
  // ===========================================================================

  logic      [    LineSlots-1:0]               slot_push;
  logic      [    LineSlots-1:0][BankBits-1:0] slot_push_bank;
  row_t      [    LineSlots-1:0]               slot_push_row;
  code_t     [    LineSlots-1:0]               slot_push_code;
  logic      [    LineSlots-1:0]               slot_ready;
  sdb_slot_t [LineReadPorts-1:0]               drain;

  for (genvar e = 0; e < LineReadPorts; e++) begin : gen_line_rd
    stv_data_line_rd #(
        .Cfg            (Cfg),
        .line_read_req_t(line_read_req_t),
        .line_read_rsp_t(line_read_rsp_t)
    ) u_line_rd (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_valid_i  (line_rd_valid_i[e]),
        .req_i        (line_rd_i[e]),
        .req_ready_o  (line_rd_ready_o[e]),
        .rsp_valid_o  (line_rd_rsp_valid_o[e]),
        .rsp_o        (line_rd_rsp_o[e]),
        .sdb_slot_i   (sdb_slot_i),
        .drain_o      (drain[e]),
        .banks_o      (line_rd_banks[e]),
        .row_o        (line_rd_row[e]),
        .grant_i      (line_rd_grant[e]),
        .bank_rdata_i (bank_rdata),
        .bank_we_i    (bank_written),
        .bank_row_i   (bank_row),
        .wb_valid_o   (slot_push[e]),
        .wb_bank_o    (slot_push_bank[e]),
        .wb_row_o     (slot_push_row[e]),
        .wb_code_o    (slot_push_code[e]),
        .wb_ready_i   (slot_ready[e]),
        .event_valid_o(event_valid[2+e]),
        .event_o      (event_data[2+e]),
        .event_ready_i(event_ready[2+e])
    );
  end

  // The MSHR's read goes first when both wait on the buffer
  assign line_drain_o = drain[LineReadMshr].valid ? drain[LineReadMshr] : drain[LineReadSnp];

  stv_data_line_wr #(
      .Cfg             (Cfg),
      .line_write_req_t(line_write_req_t)
  ) u_line_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (line_wr_valid_i),
      .req_i        (line_wr_i),
      .req_ready_o  (line_wr_ready_o),
      .done_o       (line_wr_done_o),
      .banks_o      (line_wr_banks),
      .row_o        (line_wr_row),
      .codes_o      (line_wr_code),
      .grant_i      (line_wr_grant),
      .event_valid_o(event_valid[EventInstall]),
      .event_o      (event_data[EventInstall]),
      .event_ready_i(event_ready[EventInstall])
  );

  // ===========================================================================
  // Scrubber
  // ===========================================================================

  stv_data_scrub #(
      .Cfg(Cfg)
  ) u_scrub (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ras_ctrl_i     (ras_ctrl_i),
      .set_o          (scrub_set_o),
      .way_o          (scrub_way_o),
      .state_i        (scrub_state_i),
      .flash_i        (flash_i),
      .thread_state_i (thread_state_i),
      .tag_valid_o    (scrub_tag_valid_o),
      .tag_ready_i    (scrub_tag_ready_i),
      .tag_rsp_valid_i(scrub_tag_rsp_valid_i),
      .tag_addr_i     (scrub_tag_addr_i),
      .tag_error_i    (scrub_tag_error_i),
      .lock_o         (scrub_lock_o),
      .store_wake_o   (scrub_store_wake_o),
      .mshr_lock_i    (mshr_lock_i),
      .snp_lock_i     (snp_lock_i),
      .rd_valid_o     (scrub_rd_valid),
      .rd_bank_o      (scrub_rd_bank),
      .rd_row_o       (scrub_rd_row),
      .rd_grant_i     (scrub_rd_grant),
      .bank_rdata_i   (bank_rdata),
      .bank_we_i      (bank_written),
      .bank_row_i     (bank_row),
      .wb_valid_o     (slot_push[SlotScrub]),
      .wb_bank_o      (slot_push_bank[SlotScrub]),
      .wb_row_o       (slot_push_row[SlotScrub]),
      .wb_code_o      (slot_push_code[SlotScrub]),
      .wb_ready_i     (slot_ready[SlotScrub]),
      .update_valid_o (update_valid_o),
      .update_o       (update_o),
      .abort_valid_o  (abort_valid_o),
      .abort_o        (abort_o),
      .event_valid_o  (event_valid[2+SlotScrub]),
      .event_o        (event_data[2+SlotScrub]),
      .event_ready_i  (event_ready[2+SlotScrub])
  );

  // ===========================================================================
  // Write-back slots of the line reads and the scrubber
  // ===========================================================================

  // A slot is dropped when another writer reaches its word first, in the
  // cycle of its push as well as while it waits
  for (genvar s = 0; s < LineSlots; s++) begin : gen_slot
    localparam int unsigned Fix = 2 + s;
    logic slot_valid_q;
    logic overwritten;
    logic push_overwritten;

    assign overwritten = bank_written[fix_bank[Fix]] && bank_row[fix_bank[Fix]] == fix_row[Fix];
    assign push_overwritten = bank_written[slot_push_bank[s]]
        && bank_row[slot_push_bank[s]] == slot_push_row[s];
    assign slot_ready[s] = !slot_valid_q;
    assign fix_valid[Fix] = slot_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q <= 1'b0;
      end else if (slot_valid_q) begin
        if (fix_grant[Fix] || overwritten) begin
          slot_valid_q <= 1'b0;
        end
      end else if (slot_push[s] && !push_overwritten) begin
        slot_valid_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!slot_valid_q && slot_push[s]) begin
        fix_bank[Fix] <= slot_push_bank[s];
        fix_row[Fix]  <= slot_push_row[s];
        fix_code[Fix] <= slot_push_code[s];
      end
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  // Each source holds one event. A load stage cannot wait, so a second load
  // event that finds its slot full is lost. The line engines and the
  // scrubber wait instead.
  logic       [EventSources-1:0] pending_q;
  err_event_t [EventSources-1:0] pending_event_q;
  logic       [EventSources-1:0] pick;

  assign event_ready[1:0] = '0;
  assign event_ready[EventMerge] = '0;
  assign event_ready[EventInstall] = !pending_q[EventInstall];
  for (genvar s = 2; s < EventMerge; s++) begin : gen_event_ready
    assign event_ready[s] = !pending_q[s];
  end

  always_comb begin
    pick = '0;
    for (int s = EventSources - 1; s >= 0; s--) begin
      if (pending_q[s]) begin
        pick = EventSources'(1) << s;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned s = 0; s < EventSources; s++) begin
        if (pick[s]) begin
          pending_q[s] <= 1'b0;
        end else if (event_valid[s]) begin
          pending_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < EventSources; s++) begin
      if (event_valid[s] && (!pending_q[s] || pick[s])) begin
        pending_event_q[s] <= event_data[s];
      end
    end
  end

  assign err_valid_o = pick != '0;
  always_comb begin
    err_o = '0;
    for (int unsigned s = 0; s < EventSources; s++) begin
      if (pick[s]) begin
        err_o = pending_event_q[s];
      end
    end
  end

  // ===========================================================================
  // Injection
  // ===========================================================================

  // The armed flip goes into the lowest bank written in the cycle, and is
  // reported from a flop in the next cycle. The flop also keeps the request,
  // still armed in that cycle, from flipping a second word.
  logic              inject_armed;
  logic              inject_now;
  logic              inject_done_q;
  logic  [Banks-1:0] inject_bank;
  code_t             inject_flip;

  assign inject_armed = inject_valid_i && inject_i.target == INJ_DATA && !inject_done_q;

  always_comb begin
    inject_bank = '0;
    for (int b = Banks - 1; b >= 0; b--) begin
      if (bank_written[b]) begin
        inject_bank = Banks'(1) << b;
      end
    end
    inject_flip = '0;
    if (inject_i.bits[0] && 32'(inject_i.pos0) < CodeBits) begin
      inject_flip[inject_i.pos0] = 1'b1;
    end
    if (inject_i.bits[1] && 32'(inject_i.pos1) < CodeBits) begin
      inject_flip[inject_i.pos1] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_wdata_injected[b] = bank_wdata[b];
      if (inject_armed && inject_bank[b]) begin
        bank_wdata_injected[b] = bank_wdata[b] ^ inject_flip;
      end
    end
  end

  assign inject_now = inject_armed && bank_written != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_done_q <= 1'b0;
    end else begin
      inject_done_q <= inject_now;
    end
  end

  assign inject_done_o = inject_done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_sdb_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sdb_rd_grant_o |-> sdb_rd_valid_i) and (sdb_wr_grant_o |-> sdb_wr_valid_i));

  a_line_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_wr_valid_i && !line_wr_ready_o |=> line_wr_valid_i);

  for (genvar e = 0; e < LineReadPorts; e++) begin : gen_assert_line
    a_line_rd_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        line_rd_valid_i[e] && !line_rd_ready_o[e] |=> line_rd_valid_i[e]);
  end

  a_event_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o |-> !$isunknown(err_o));

  a_merge_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sdb_rd_valid_q && (merge_corrected || merge_poison) |-> merge_nonzero
      && !$isunknown(
      merge_data
  ));

  a_ld_event_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (event_valid[0] |-> !pending_q[0] || pick[0]) and (event_valid[1] |-> !pending_q[1] || pick[1]));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
