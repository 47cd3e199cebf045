// =============================================================================
// stv_req.sv : Core ports, load and store pipes
// =============================================================================

module stv_req
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg         = StvDefaultCfg,
    parameter type      load_req_t  = stv_pkg::load_req_t,
    parameter type      load_rsp_t  = stv_pkg::load_rsp_t,
    parameter type      store_req_t = stv_pkg::store_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Core load ports
    input  logic      [1:0] ld_req_valid_i,
    output logic      [1:0] ld_req_ready_o,
    input  load_req_t [1:0] ld_req_i,
    output logic      [1:0] ld_rsp_valid_o,
    output load_rsp_t [1:0] ld_rsp_o,

    // Core store port
    input  logic                     st_req_valid_i,
    output logic       [Threads-1:0] st_req_ready_o,
    input  store_req_t               st_req_i,

    // TX operations and thread state
    output logic                        txop_valid_o,
    output txop_req_t                   txop_o,
    input  logic                        txop_ready_i,
    input  logic          [Threads-1:0] txop_done_i,
    input  thread_state_t [Threads-1:0] thread_state_i,
    input  logic          [Threads-1:0] thread_end_i,
    input  flash_t                      flash_i,
    output logic          [Threads-1:0] store_empty_o,

    // Lookups (LD0, LD1, ST), answered one cycle later
    output logic           [        2:0] lookup_valid_o,
    output lookup_req_t    [        2:0] lookup_req_o,
    input  lookup_rsp_t    [        2:0] lookup_rsp_i,
    input  vb_lookup_rsp_t [        2:0] vb_lookup_rsp_i,
    input  logic           [Threads-1:0] sig_st_hit_i,

    // Line state updates and abort requests (LD0, LD1, ST)
    output logic         [2:0] update_valid_o,
    output line_update_t [2:0] update_o,
    output logic         [2:0] abort_valid_o,
    output abort_req_t   [2:0] abort_o,

    // Misses and wakes
    output logic       [2:0] miss_valid_o,
    output miss_req_t  [2:0] miss_o,
    input  logic       [2:0] miss_accept_i,
    input  logic       [1:0] wake_valid_i,
    input  load_wake_t [1:0] wake_i,
    output logic       [1:0] wake_ready_o,
    input  logic             mshr_store_wake_i,
    input  logic             snp_store_wake_i,
    input  logic             abt_store_wake_i,
    input  logic             mshr_line_wake_valid_i,
    input  line_addr_t       mshr_line_wake_addr_i,
    input  logic             line_wake_valid_i,
    input  line_addr_t       line_wake_addr_i,

    // Clean copy before speculation
    output logic                           copy_valid_o,
    output copy_req_t                      copy_o,
    input  logic                           copy_ready_i,
    input  logic                           copy_done_i,
    output logic                           copy_live_o,
    output logic       [      Threads-1:0] copy_owner_o,
    output copy_keep_t [CopyKeepSlots-1:0] copy_keep_o,

    // Interlocks
    input  line_lock_t [             LockSlots-1:0] mshr_lock_i,
    input  line_lock_t [             LockSlots-1:0] snp_lock_i,
    output inflight_t  [         InflightSlots-1:0] inflight_o,
    output sdb_slot_t  [Cfg.StoreBufferEntries-1:0] sdb_slot_o,

    // Load bank reads
    output logic   [      1:0]                    ld_bank_valid_o,
    output logic   [      1:0]                    ld_bank_drop_o,
    input  logic   [Banks-1:0]                    ld_bank_steal_i,
    output logic   [      1:0][     BankBits-1:0] ld_bank_o,
    output logic   [      1:0][row_bits(Cfg)-1:0] ld_row_o,
    output logic   [      1:0]                    ld_dirty_o,
    output paddr_t [      1:0]                    ld_addr_o,
    input  code_t  [      1:0]                    ld_code_i,
    input  logic   [      1:0]                    ld_syndrome_nz_i,
    input  logic   [      1:0]                    ld_fix_valid_i,
    input  word_t  [      1:0]                    ld_fix_data_i,
    input  logic   [      1:0]                    ld_fix_corrected_i,
    input  logic   [      1:0]                    ld_fix_uncorrectable_i,
    input  logic   [      1:0]                    ld_fix_poison_i,
    output logic   [      1:0]                    ld_dirty_late_o,

    // Store data buffer bank access
    output logic                           sdb_rd_valid_o,
    output line_addr_t                     sdb_rd_line_o,
    output logic       [     BankBits-1:0] sdb_rd_bank_o,
    output logic       [row_bits(Cfg)-1:0] sdb_rd_row_o,
    input  logic                           sdb_rd_grant_i,
    input  logic                           sdb_rd_code_valid_i,
    input  code_t                          sdb_rd_code_i,
    output logic                           sdb_wr_valid_o,
    output logic       [     BankBits-1:0] sdb_wr_bank_o,
    output logic       [row_bits(Cfg)-1:0] sdb_wr_row_o,
    output code_t                          sdb_wr_code_o,
    input  logic                           sdb_wr_grant_i,
    input  sdb_slot_t                      line_drain_i
);

  import stv_req_pkg::*;

  // ===========================================================================
  // Cross-pipe wiring
  // ===========================================================================

  queue_view_t  [Threads-1:0][Cfg.StoreQueueDepth-1:0] queue_view;
  logic         [Threads-1:0]                          queue_empty;
  logic         [Threads-1:0]                          sdb_pending;
  store_probe_t                                        store_probe;
  load_probe_t  [        1:0]                          probe_t1;
  load_probe_t  [        1:0]                          probe_t2;
  // Only the correction of port 0 is seen by port 1
  // verilator lint_off UNUSEDSIGNAL
  logic         [        1:0]                          fix_pending;
  line_addr_t   [        1:0]                          fix_line;
  // verilator lint_on UNUSEDSIGNAL
  // Only port 0 claims a bank ahead of the other port
  // verilator lint_off UNUSEDSIGNAL
  logic         [        1:0]                          claim_valid;
  logic         [        1:0]                          claim_locked;
  logic         [        1:0][           BankBits-1:0] claim_bank;
  word_addr_t   [        1:0]                          claim_addr;
  // verilator lint_on UNUSEDSIGNAL
  sdb_query_t   [        3:0]                          sdb_query;
  forward_t     [        3:0]                          sdb_forward;
  logic                                                sdb_push_valid;
  sdb_push_t                                           sdb_push;
  logic                                                sdb_ready;
  copy_keep_t                                          sdb_release;
  wake_set_t                                           store_wake;
  logic         [        1:0]                          early_bank_valid;
  logic         [        1:0][           BankBits-1:0] early_bank;
  logic         [  Banks-1:0]                          load_banks;
  logic         [        1:0]                          miss_counted;
  logic         [        1:0]                          wake_done;
  thread_t      [        1:0]                          miss_thread;
  load_id_t     [        1:0]                          miss_id;
  line_addr_t   [        1:0]                          miss_line;
  logic         [        1:0]                          miss_wait;
  logic         [        1:0]                          miss_refused;
  thread_t                                             pending_thread;
  line_addr_t                                          pending_line;
  logic                                                pending_load;
  logic                                                miss_released;
  logic                                                ecc_abort_valid;
  thread_t                                             ecc_abort_thread;
  line_addr_t                                          ecc_abort_line;
  logic                                                ecc_abort_taken;
  logic                                                line_wake_q;
  line_addr_t                                          line_wake_addr_q;
  thread_t      [        1:0]                          miss_request_thread;
  line_addr_t   [        1:0]                          miss_request_line;

  always_comb begin
    store_wake = '0;
    store_wake[WakeMshr] = mshr_store_wake_i || mshr_line_wake_valid_i;
    store_wake[WakeSnoop] = snp_store_wake_i;
    store_wake[WakeAbort] = abt_store_wake_i;
    store_wake[WakeRelease] = miss_released;
  end

  // The port slices of the top level put the load pipes first, in order
  if (LookupLd0 != 0 || LookupLd1 != 1 || LookupSt != 2 || UpdateLd0 != 0 || UpdateLd1 != 1
      || UpdateSt != 2 || AbortLd0 != 0 || AbortLd1 != 1 || AbortSt != 2) begin : gen_order_error
    $error("stv_req: lookup, update and abort ports must be ordered LD0, LD1, ST");
  end
  assign store_empty_o = queue_empty & ~sdb_pending;

  // The buffer's bank choice uses the T+1 banks before the tag compare
  always_comb begin
    load_banks = '0;
    for (int unsigned p = 0; p < 2; p++) begin
      if (early_bank_valid[p]) begin
        load_banks[early_bank[p]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Load pipes
  // ===========================================================================

  logic [1:0] load_ready;

  // Ready is low in reset here rather than in the pipes, whose budget leaves
  // no time for a path from rst_ni to an output
  assign ld_req_ready_o = rst_ni ? load_ready : 2'b00;

  for (genvar p = 0; p < 2; p++) begin : gen_load
    stv_req_load_pipe #(
        .Cfg       (Cfg),
        .Port      (p),
        .load_req_t(load_req_t),
        .load_rsp_t(load_rsp_t)
    ) u_load (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .ld_req_valid_i     (ld_req_valid_i[p]),
        .ld_req_ready_o     (load_ready[p]),
        .ld_req_i           (ld_req_i[p]),
        .ld_rsp_valid_o     (ld_rsp_valid_o[p]),
        .ld_rsp_o           (ld_rsp_o[p]),
        .wake_valid_i       (wake_valid_i[p]),
        .wake_i             (wake_i[p]),
        .wake_ready_o       (wake_ready_o[p]),
        .thread_state_i     (thread_state_i),
        .thread_end_i       (thread_end_i),
        .flash_i            (flash_i),
        .lookup_valid_o     (lookup_valid_o[p]),
        .lookup_req_o       (lookup_req_o[p]),
        .lookup_rsp_i       (lookup_rsp_i[p]),
        .vb_lookup_rsp_i    (vb_lookup_rsp_i[p]),
        .update_valid_o     (update_valid_o[p]),
        .update_o           (update_o[p]),
        .abort_valid_o      (abort_valid_o[p]),
        .abort_o            (abort_o[p]),
        .peer_update_valid_i(update_valid_o[1-p]),
        .peer_update_i      (update_o[1-p]),
        .miss_valid_o       (miss_valid_o[p]),
        .miss_counted_o     (miss_counted[p]),
        .wake_done_o        (wake_done[p]),
        .miss_wait_o        (miss_wait[p]),
        .miss_refused_o     (miss_refused[p]),
        .miss_thread_o      (miss_thread[p]),
        .miss_id_o          (miss_id[p]),
        .miss_line_o        (miss_line[p]),
        .miss_o             (miss_o[p]),
        .miss_accept_i      (miss_accept_i[p]),
        .mshr_lock_i        (mshr_lock_i),
        .snp_lock_i         (snp_lock_i),
        .queue_view_i       (queue_view),
        .store_probe_i      (store_probe),
        .peer_probe_i       (probe_t1[1-p]),
        .probe_t1_o         (probe_t1[p]),
        .probe_t2_o         (probe_t2[p]),
        .inflight_t1_o      (inflight_o[p==0?InflightLd0T1 : InflightLd1T1]),
        .inflight_t2_o      (inflight_o[p==0?InflightLd0T2 : InflightLd1T2]),
        .peer_claim_valid_i (p == 0 ? 1'b0 : claim_valid[0]),
        .peer_claim_hit_i   (lookup_rsp_i[LookupLd0].hit),
        .peer_claim_locked_i(claim_locked[0]),
        .peer_claim_bank_i  (claim_bank[0]),
        .peer_claim_addr_i  (claim_addr[0]),
        .bank_steal_i       (ld_bank_steal_i),
        .early_bank_valid_o (early_bank_valid[p]),
        .early_bank_o       (early_bank[p]),
        .claim_valid_o      (claim_valid[p]),
        .claim_locked_o     (claim_locked[p]),
        .claim_bank_o       (claim_bank[p]),
        .claim_addr_o       (claim_addr[p]),
        .sdb_query_o        (sdb_query[p]),
        .sdb_forward_i      (sdb_forward[p]),
        .sdb_early_query_o  (sdb_query[2+p]),
        .sdb_early_forward_i(sdb_forward[2+p]),
        .bank_valid_o       (ld_bank_valid_o[p]),
        .bank_drop_o        (ld_bank_drop_o[p]),
        .bank_o             (ld_bank_o[p]),
        .row_o              (ld_row_o[p]),
        .dirty_o            (ld_dirty_o[p]),
        .addr_o             (ld_addr_o[p]),
        .code_i             (ld_code_i[p]),
        .syndrome_nz_i      (ld_syndrome_nz_i[p]),
        .fix_data_i         (ld_fix_data_i[p]),
        .fix_uncorrectable_i(ld_fix_uncorrectable_i[p]),
        .fix_poison_i       (ld_fix_poison_i[p]),
        .dirty_late_o       (ld_dirty_late_o[p]),
        .fix_pending_o      (fix_pending[p]),
        .fix_line_o         (fix_line[p]),
        .peer_fix_pending_i (p == 0 ? 1'b0 : fix_pending[0]),
        .peer_fix_line_i    (fix_line[0])
    );
  end

  // ===========================================================================
  // Store pipe
  // ===========================================================================

  stv_req_store_pipe #(
      .Cfg        (Cfg),
      .store_req_t(store_req_t)
  ) u_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .st_req_valid_i    (st_req_valid_i),
      .st_req_ready_o    (st_req_ready_o),
      .st_req_i          (st_req_i),
      .txop_valid_o      (txop_valid_o),
      .txop_o            (txop_o),
      .txop_ready_i      (txop_ready_i),
      .txop_done_i       (txop_done_i),
      .thread_state_i    (thread_state_i),
      .flash_i           (flash_i),
      .lookup_valid_o    (lookup_valid_o[LookupSt]),
      .lookup_req_o      (lookup_req_o[LookupSt]),
      .lookup_rsp_i      (lookup_rsp_i[LookupSt]),
      .vb_lookup_rsp_i   (vb_lookup_rsp_i[LookupSt]),
      .sig_hit_i         (sig_st_hit_i),
      .update_valid_o    (update_valid_o[UpdateSt]),
      .update_o          (update_o[UpdateSt]),
      .abort_valid_o     (abort_valid_o[AbortSt]),
      .abort_o           (abort_o[AbortSt]),
      .miss_valid_o      (miss_valid_o[2]),
      .miss_o            (miss_o[2]),
      .miss_accept_i     (miss_accept_i[2]),
      .store_wake_i      (store_wake),
      .line_wake_valid_i (line_wake_q),
      .line_wake_addr_i  (line_wake_addr_q),
      .mshr_line_valid_i (mshr_line_wake_valid_i),
      .mshr_line_addr_i  (mshr_line_wake_addr_i),
      .pending_thread_o  (pending_thread),
      .pending_line_o    (pending_line),
      .pending_load_i    (pending_load),
      .ecc_abort_valid_i (ecc_abort_valid),
      .ecc_abort_thread_i(ecc_abort_thread),
      .ecc_abort_line_i  (ecc_abort_line),
      .ecc_abort_taken_o (ecc_abort_taken),
      .copy_valid_o      (copy_valid_o),
      .copy_o            (copy_o),
      .copy_ready_i      (copy_ready_i),
      .copy_done_i       (copy_done_i),
      .copy_live_o       (copy_live_o),
      .copy_owner_o      (copy_owner_o),
      .copy_keep_o       (copy_keep_o),
      .mshr_lock_i       (mshr_lock_i),
      .snp_lock_i        (snp_lock_i),
      .load_t1_i         (probe_t1),
      .load_t2_i         (probe_t2),
      .ld_update_valid_i (update_valid_o[UpdateLd1:UpdateLd0]),
      .ld_update_i       (update_o[UpdateLd1:UpdateLd0]),
      .store_probe_o     (store_probe),
      .queue_view_o      (queue_view),
      .queue_empty_o     (queue_empty),
      .inflight_s1_o     (inflight_o[InflightStS1]),
      .inflight_s2_o     (inflight_o[InflightStS2]),
      .sdb_push_valid_o  (sdb_push_valid),
      .sdb_push_o        (sdb_push),
      .sdb_ready_i       (sdb_ready),
      .sdb_release_o     (sdb_release)
  );

  // ===========================================================================
  // Line installs seen by the store pipe
  // ===========================================================================

  // Registered to keep the install logic of the MSHR unit off the park path.
  // They catch an install between a store's lookup and its park, and the
  // parked stores wait for the MSHR wake of their line instead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_wake_q <= 1'b0;
      line_wake_addr_q <= '0;
    end else begin
      line_wake_q <= line_wake_valid_i;
      if (line_wake_valid_i) begin
        line_wake_addr_q <= line_wake_addr_i;
      end
    end
  end

  // ===========================================================================
  // Loads waiting for a wake
  // ===========================================================================

  for (genvar p = 0; p < 2; p++) begin : gen_miss_request
    assign miss_request_thread[p] = miss_o[p].thread;
    assign miss_request_line[p]   = line_of(miss_o[p].addr);
  end

  stv_req_miss_table #(
      .Entries(Cfg.Mshrs + Cfg.InstallEntries + 2)
  ) u_miss_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .miss_i          (miss_counted),
      .done_i          (wake_done),
      .thread_i        (miss_thread),
      .id_i            (miss_id),
      .line_i          (miss_line),
      .wait_i          (miss_wait),
      .refused_i       (miss_refused),
      .request_i       (miss_valid_o[1:0]),
      .request_thread_i(miss_request_thread),
      .request_line_i  (miss_request_line),
      .query_thread_i  (pending_thread),
      .query_line_i    (pending_line),
      .query_hit_o     (pending_load),
      .released_o      (miss_released)
  );

  // ===========================================================================
  // Store data buffer
  // ===========================================================================

  stv_req_sdb #(
      .Cfg(Cfg)
  ) u_sdb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_valid_i      (sdb_push_valid),
      .push_i            (sdb_push),
      .ready_o           (sdb_ready),
      .release_i         (sdb_release),
      .flash_i           (flash_i),
      .thread_pending_o  (sdb_pending),
      .query_i           (sdb_query[1:0]),
      .forward_o         (sdb_forward[1:0]),
      .early_query_i     (sdb_query[3:2]),
      .early_forward_o   (sdb_forward[3:2]),
      .load_banks_i      (load_banks),
      .rd_valid_o        (sdb_rd_valid_o),
      .rd_line_o         (sdb_rd_line_o),
      .rd_bank_o         (sdb_rd_bank_o),
      .rd_row_o          (sdb_rd_row_o),
      .rd_grant_i        (sdb_rd_grant_i),
      .rd_code_valid_i   (sdb_rd_code_valid_i),
      .rd_code_i         (sdb_rd_code_i),
      .wr_valid_o        (sdb_wr_valid_o),
      .wr_bank_o         (sdb_wr_bank_o),
      .wr_row_o          (sdb_wr_row_o),
      .wr_code_o         (sdb_wr_code_o),
      .wr_grant_i        (sdb_wr_grant_i),
      .ecc_abort_valid_o (ecc_abort_valid),
      .ecc_abort_thread_o(ecc_abort_thread),
      .ecc_abort_line_o  (ecc_abort_line),
      .ecc_abort_taken_i (ecc_abort_taken),
      .slot_o            (sdb_slot_o),
      .line_drain_i      (line_drain_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> ld_req_ready_o == 2'b00);

  for (genvar p = 0; p < 2; p++) begin : gen_assert_load
    a_fix_flags :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ld_fix_valid_i[p] |-> $onehot0(
        {ld_fix_corrected_i[p], ld_fix_uncorrectable_i[p], ld_fix_poison_i[p]}
    ));
  end

  // Two load ports read one bank only for one word
  a_one_bank_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ld_bank_valid_o[0] && ld_bank_valid_o[1] && ld_bank_o[0] == ld_bank_o[1]
      |-> ld_row_o[0] == ld_row_o[1]);

  // Two ports of this unit never update one line in a cycle, except two
  // SET_READs from the load ports, or a load's SET_READ with the SET_WRITE of
  // a tracked store of its thread
  for (genvar a = 0; a < 3; a++) begin : gen_assert_update
    for (genvar b = a + 1; b < 3; b++) begin : gen_pair
      a_one_update_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          update_valid_o[a] && update_valid_o[b]
          && update_o[a].set == update_o[b].set && update_o[a].way == update_o[b].way
          |-> update_o[a].kind == UPD_SET_READ
              && (update_o[b].kind == UPD_SET_READ
                  || (b == UpdateSt && update_o[b].kind == UPD_SET_WRITE
                      && update_o[b].wr == update_o[a].rd)));
    end
  end

  a_store_empty_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(store_empty_o));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
