// =============================================================================
// stv_sig.sv : Read signatures and write-set victim buffer
// =============================================================================

module stv_sig
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg             = StvDefaultCfg,
    parameter type      vb_insert_t     = stv_pkg::vb_insert_t,
    parameter type      line_read_rsp_t = stv_pkg::line_read_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups (LD0, LD1, ST, SNP), answered one cycle later
    input  logic           [LookupPorts-1:0] lookup_valid_i,
    input  lookup_req_t    [LookupPorts-1:0] lookup_req_i,
    output vb_lookup_rsp_t [LookupPorts-1:0] vb_lookup_rsp_o,
    output logic           [    Threads-1:0] sig_st_hit_o,
    output logic           [    Threads-1:0] sig_snp_hit_o,

    // Read-set evictions
    input logic        sig_insert_valid_i,
    input sig_insert_t sig_insert_i,

    // Read-set lines invalidated in the state array
    input logic        [UpdatePorts-1:0] txs_insert_valid_i,
    input sig_insert_t [UpdatePorts-1:0] txs_insert_i,

    // Write-set evictions
    input  logic       vb_insert_valid_i,
    input  vb_insert_t vb_insert_i,
    output logic       vb_insert_ready_o,

    // Entry reads (MSHR swap-back, snoop); each read frees its entry
    input  logic           [VbReadPorts-1:0] vb_read_valid_i,
    input  line_addr_t     [VbReadPorts-1:0] vb_read_addr_i,
    input  thread_t                          vb_read_owner_i,
    output logic           [VbReadPorts-1:0] vb_read_ready_o,
    output logic           [VbReadPorts-1:0] vb_read_rsp_valid_o,
    output line_read_rsp_t [VbReadPorts-1:0] vb_read_rsp_o,

    // Committed-entry searches for misses, answered one cycle later
    input  line_addr_t [SearchPorts-1:0]              vb_search_addr_i,
    output logic       [SearchPorts-1:0]              vb_search_hit_o,
    output logic       [SearchPorts-1:0][Threads-1:0] vb_search_owner_o,

    // Committed entries drain to the writeback buffer
    output logic      vb_drain_valid_o,
    output wb_alloc_t vb_drain_o,
    input  logic      vb_drain_ready_i,

    // Lines held by a swap-back, an eviction or a copy
    input line_lock_t [LockSlots-1:0] mshr_lock_i,

    // Flash and capacity aborts
    input  flash_t                      flash_i,
    input  thread_state_t [Threads-1:0] thread_state_i,
    output logic                        abort_valid_o,
    output abort_req_t                  abort_o,

    // RAS
    input  logic        inject_valid_i,
    input  inject_cmd_t inject_i,
    output logic        inject_done_o,
    output logic        err_valid_o,
    output err_event_t  err_o
);

  // ===========================================================================
  // Signatures
  // ===========================================================================

  localparam int unsigned TestSt = 0;
  localparam int unsigned TestSnp = 1;

  logic       [        1:0]              test_valid;
  line_addr_t [        1:0]              test_addr;
  logic       [        1:0][Threads-1:0] test_hit;
  logic       [Threads-1:0]              sig_parity_error;
  logic                                  sig_inject_done;

  assign test_valid[TestSt] = lookup_valid_i[LookupSt];
  assign test_valid[TestSnp] = lookup_valid_i[LookupSnp];
  assign test_addr[TestSt] = lookup_req_i[LookupSt].addr;
  assign test_addr[TestSnp] = lookup_req_i[LookupSnp].addr;
  assign sig_st_hit_o = test_hit[TestSt];
  assign sig_snp_hit_o = test_hit[TestSnp];

  stv_sig_signature #(
      .Cfg        (Cfg),
      .InsertPorts(UpdatePorts + 1),
      .LatePorts  (UpdatePorts)
  ) u_signature (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_valid_i  (test_valid),
      .test_addr_i   (test_addr),
      .test_hit_o    (test_hit),
      .insert_valid_i({txs_insert_valid_i, sig_insert_valid_i}),
      .insert_i      ({txs_insert_i, sig_insert_i}),
      .flash_i       (flash_i),
      .thread_state_i(thread_state_i),
      .inject_valid_i(inject_valid_i),
      .inject_i      (inject_i),
      .inject_done_o (sig_inject_done),
      .parity_error_o(sig_parity_error)
  );

  // ===========================================================================
  // Victim buffer
  // ===========================================================================

  logic             capacity_valid;
  thread_t          capacity_thread;
  logic             ecc_valid;
  thread_t          ecc_thread;
  line_addr_t       ecc_addr;
  logic             vb_inject_done;
  logic             vb_ce_valid;
  logic             vb_ue_valid;
  paddr_t           vb_error_addr;
  logic       [7:0] vb_error_syndrome;

  stv_sig_victim #(
      .Cfg            (Cfg),
      .vb_insert_t    (vb_insert_t),
      .line_read_rsp_t(line_read_rsp_t)
  ) u_victim (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_valid_i   (lookup_valid_i),
      .lookup_req_i     (lookup_req_i),
      .lookup_rsp_o     (vb_lookup_rsp_o),
      .insert_valid_i   (vb_insert_valid_i),
      .insert_i         (vb_insert_i),
      .insert_ready_o   (vb_insert_ready_o),
      .read_valid_i     (vb_read_valid_i),
      .read_addr_i      (vb_read_addr_i),
      .read_owner_i     (vb_read_owner_i),
      .read_ready_o     (vb_read_ready_o),
      .read_rsp_valid_o (vb_read_rsp_valid_o),
      .read_rsp_o       (vb_read_rsp_o),
      .search_addr_i    (vb_search_addr_i),
      .search_hit_o     (vb_search_hit_o),
      .search_owner_o   (vb_search_owner_o),
      .drain_valid_o    (vb_drain_valid_o),
      .drain_o          (vb_drain_o),
      .drain_ready_i    (vb_drain_ready_i),
      .mshr_lock_i      (mshr_lock_i),
      .flash_i          (flash_i),
      .thread_state_i   (thread_state_i),
      .capacity_valid_o (capacity_valid),
      .capacity_thread_o(capacity_thread),
      .ecc_valid_o      (ecc_valid),
      .ecc_thread_o     (ecc_thread),
      .ecc_addr_o       (ecc_addr),
      .inject_valid_i   (inject_valid_i),
      .inject_i         (inject_i),
      .inject_done_o    (vb_inject_done),
      .ce_valid_o       (vb_ce_valid),
      .ue_valid_o       (vb_ue_valid),
      .error_addr_o     (vb_error_addr),
      .error_syndrome_o (vb_error_syndrome)
  );

  assign inject_done_o = sig_inject_done || vb_inject_done;

  // ===========================================================================
  // Abort requests
  // ===========================================================================

  // One pending request per thread, the highest cause kept for one
  // transaction, sent round robin.
  typedef struct packed {
    logic         valid;
    seq_t         seq;
    abort_cause_e cause;
    logic         addr_valid;
    line_addr_t   addr;
  } pending_abort_t;

  pending_abort_t [Threads-1:0] pending_q;
  pending_abort_t [Threads-1:0] request;
  logic                         send_thread;
  logic                         last_sent_q;

  always_comb begin
    for (int unsigned thread = 0; thread < Threads; thread++) begin
      request[thread]       = '0;
      request[thread].seq   = thread_state_i[thread].seq;
      request[thread].cause = CAUSE_NONE;
      if (|sig_parity_error) begin
        request[thread].valid = 1'b1;
        request[thread].cause = CAUSE_TXS_PARITY;
      end else if (ecc_valid && ecc_thread == thread_t'(thread)) begin
        request[thread].valid      = 1'b1;
        request[thread].cause      = CAUSE_ECC;
        request[thread].addr_valid = 1'b1;
        request[thread].addr       = ecc_addr;
      end else if (capacity_valid && capacity_thread == thread_t'(thread)) begin
        request[thread].valid = 1'b1;
        request[thread].cause = CAUSE_CAPACITY;
      end
    end
  end

  always_comb begin
    if (pending_q[0].valid && pending_q[1].valid) begin
      send_thread = !last_sent_q;
    end else begin
      send_thread = pending_q[1].valid;
    end
  end

  assign abort_valid_o = pending_q[0].valid || pending_q[1].valid;
  assign abort_o.thread = send_thread;
  assign abort_o.seq = pending_q[send_thread].seq;
  assign abort_o.cause = pending_q[send_thread].cause;
  assign abort_o.signature = 1'b0;
  assign abort_o.addr_valid = pending_q[send_thread].addr_valid;
  assign abort_o.addr = pending_q[send_thread].addr;

  logic [Threads-1:0] pending_clear;
  logic [Threads-1:0] pending_load;

  always_comb begin
    for (int unsigned thread = 0; thread < Threads; thread++) begin
      logic sent;
      logic ended;
      logic keep;

      sent = abort_valid_o && send_thread == thread_t'(thread);
      ended = flash_i.commit[thread] || flash_i.rollback[thread] ||
          (thread_state_i[thread].doomed &&
           thread_state_i[thread].seq == pending_q[thread].seq);
      keep = pending_q[thread].valid && !sent && !ended &&
          pending_q[thread].seq == request[thread].seq &&
          pending_q[thread].cause <= request[thread].cause;

      pending_clear[thread] = sent || ended;
      pending_load[thread] = request[thread].valid && !keep;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      last_sent_q <= 1'b0;
    end else begin
      if (abort_valid_o) begin
        last_sent_q <= send_thread;
      end
      for (int unsigned thread = 0; thread < Threads; thread++) begin
        if (pending_clear[thread]) begin
          pending_q[thread].valid <= 1'b0;
        end
        if (pending_load[thread]) begin
          pending_q[thread] <= request[thread];
        end
      end
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  // One slot per source, reported highest class first. A slot waits at most
  // three cycles, and a second event of its source in that time is dropped.
  localparam int unsigned EventSlots = 2 + Threads;
  localparam int unsigned SlotUe = 0;
  localparam int unsigned SlotCe = 1;
  localparam int unsigned SlotParity = 2;

  err_event_t [EventSlots-1:0] event_q;
  logic       [EventSlots-1:0] event_valid_q;
  logic       [EventSlots-1:0] event_new;
  err_event_t [EventSlots-1:0] event_in;
  logic       [EventSlots-1:0] event_send;

  always_comb begin
    event_new                   = '0;
    event_in                    = '0;

    event_new[SlotUe]           = vb_ue_valid;
    event_in[SlotUe].cls        = ERR_VB_UE;
    event_in[SlotUe].unit       = UNIT_SIG;
    event_in[SlotUe].addr_valid = 1'b1;
    event_in[SlotUe].addr       = vb_error_addr;
    event_in[SlotUe].syndrome   = vb_error_syndrome;

    event_new[SlotCe]           = vb_ce_valid;
    event_in[SlotCe].cls        = ERR_DATA_CE;
    event_in[SlotCe].unit       = UNIT_SIG;
    event_in[SlotCe].addr_valid = 1'b1;
    event_in[SlotCe].addr       = vb_error_addr;
    event_in[SlotCe].syndrome   = vb_error_syndrome;

    for (int unsigned thread = 0; thread < Threads; thread++) begin
      event_new[SlotParity+thread]     = sig_parity_error[thread];
      event_in[SlotParity+thread].cls  = ERR_SIG_PARITY;
      event_in[SlotParity+thread].unit = UNIT_SIG;
    end
  end

  always_comb begin
    event_send = '0;
    for (int unsigned slot = EventSlots; slot > 0; slot--) begin
      if (event_valid_q[slot-1]) begin
        event_send = '0;
        event_send[slot-1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q       <= '0;
      event_valid_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < EventSlots; slot++) begin
        if (event_send[slot]) begin
          event_valid_q[slot] <= 1'b0;
        end
        if (event_new[slot] && (!event_valid_q[slot] || event_send[slot])) begin
          event_valid_q[slot] <= 1'b1;
          event_q[slot]       <= event_in[slot];
        end
      end
    end
  end

  always_comb begin
    err_o = '0;
    for (int unsigned slot = 0; slot < EventSlots; slot++) begin
      if (event_send[slot]) begin
        err_o = event_q[slot];
      end
    end
  end

  assign err_valid_o = |event_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET

  a_abort_cause_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_valid_o |-> abort_o.cause inside {CAUSE_TXS_PARITY, CAUSE_ECC, CAUSE_CAPACITY});

  a_one_event_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(event_send));

  a_parity_aborts_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |sig_parity_error |=> pending_q[0].valid || !$past(
      thread_state_i[0].active
  ) || $past(
      flash_i.commit[0] || flash_i.rollback[0]
  ) || $past(
      abort_valid_o && send_thread == 1'b0
  ));

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
