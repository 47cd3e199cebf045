// =============================================================================
// stv_top.sv : Silverton-HTM L1 data cache top level
// =============================================================================

module stv_top
  import stv_pkg::*;
#(
    parameter stv_pkg::stv_cfg_t Cfg = stv_pkg::StvBuildCfg,
    parameter type load_req_t  = stv_pkg::load_req_t,
    parameter type load_rsp_t  = stv_pkg::load_rsp_t,
    parameter type store_req_t = stv_pkg::store_req_t,
    parameter type tx_rsp_t    = stv_pkg::tx_rsp_t,
    parameter type abort_note_t = stv_pkg::abort_note_t,
    parameter type fab_req_t   = stv_pkg::fab_req_t,
    parameter type fab_wdat_t  = stv_pkg::fab_wdat_t,
    parameter type fab_snp_t   = stv_pkg::fab_snp_t,
    parameter type fab_srsp_t  = stv_pkg::fab_srsp_t,
    parameter type fab_rsp_t   = stv_pkg::fab_rsp_t,
    parameter type fab_rdat_t  = stv_pkg::fab_rdat_t,
    parameter type apb_req_t   = stv_pkg::apb_req_t,
    parameter type apb_rsp_t   = stv_pkg::apb_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,

    // Load ports (p = 0, 1)
    input  logic       [1:0]                ld_req_valid_i,
    output logic       [1:0]                ld_req_ready_o,
    input  load_req_t  [1:0]                ld_req_i,
    output logic       [1:0]                ld_rsp_valid_o,
    output load_rsp_t  [1:0]                ld_rsp_o,

    // Store and TX operation port, one ready per thread
    input  logic                            st_req_valid_i,
    output logic       [1:0]                st_req_ready_o,
    input  store_req_t                      st_req_i,

    // TX responses and abort notes, one channel per thread
    output logic       [1:0]                tx_rsp_valid_o,
    output tx_rsp_t    [1:0]                tx_rsp_o,
    output logic       [1:0]                abort_valid_o,
    output abort_note_t [1:0]               abort_o,

    // Fabric
    output logic                            fab_reset_o,
    output logic                            fab_req_valid_o,
    output fab_req_t                        fab_req_o,
    input  logic                            fab_req_credit_i,
    output logic                            fab_wdat_valid_o,
    output fab_wdat_t                       fab_wdat_o,
    input  logic                            fab_wdat_credit_i,
    output logic                            fab_srsp_valid_o,
    output fab_srsp_t                       fab_srsp_o,
    input  logic                            fab_srsp_credit_i,
    input  logic                            fab_snp_valid_i,
    input  fab_snp_t                        fab_snp_i,
    output logic                            fab_snp_credit_o,
    input  logic                            fab_rsp_valid_i,
    input  fab_rsp_t                        fab_rsp_i,
    input  logic                            fab_rdat_valid_i,
    input  fab_rdat_t                       fab_rdat_i,

    // Registers
    input  apb_req_t                        apb_req_i,
    output apb_rsp_t                        apb_rsp_o,
    output logic                            irq_o
);


  // ===========================================================================
  // Reset
  // ===========================================================================

  logic                                            rst_n;

  stv_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Pipes and transactional control
  // ===========================================================================

  logic                                            txop_valid;
  txop_req_t                                       txop;
  logic                                            txop_ready;
  thread_state_t    [Threads-1:0]                  thread_state;
  logic             [Threads-1:0]                  thread_end;
  flash_t                                          flash;
  logic             [Threads-1:0]                  store_empty;
  logic                                            abt_store_wake;
  logic                                            token_valid;
  logic                                            token_release;
  logic                                            token_ready;
  logic                                            token_grant;
  logic                                            token_release_done;
  tm_event_t                                       tm_event;

  logic             [LookupPorts-1:0]              lookup_valid;
  lookup_req_t      [LookupPorts-1:0]              lookup_req;
  lookup_rsp_t      [LookupPorts-1:0]              lookup_rsp;
  vb_lookup_rsp_t   [LookupPorts-1:0]              vb_lookup_rsp;
  logic             [Threads-1:0]                  sig_st_hit;
  logic             [Threads-1:0]                  sig_snp_hit;

  logic             [UpdatePorts-1:0]              update_valid;
  line_update_t     [UpdatePorts-1:0]              update;
  logic             [AbortSources-1:0]             abort_valid;
  abort_req_t       [AbortSources-1:0]             abort_req;
  logic             [Threads-1:0]                  txs_abort_valid;
  abort_req_t       [Threads-1:0]                  txs_abort;
  logic                                            txs_parity_error;

  logic             [2:0]                          miss_valid;
  miss_req_t        [2:0]                          miss;
  logic             [2:0]                          miss_accept;
  logic             [1:0]                          wake_valid;
  load_wake_t       [1:0]                          wake;
  logic             [1:0]                          wake_ready;
  logic                                            mshr_store_wake;
  logic                                            mshr_line_wake;
  line_addr_t                                      mshr_line_wake_addr;
  logic                                            snp_store_wake;
  logic                                            copy_valid;
  copy_req_t                                       copy;
  logic                                            copy_ready;
  logic                                            copy_done;
  logic                                            copy_live;
  logic             [Threads-1:0]                  copy_owner;
  copy_keep_t       [CopyKeepSlots-1:0]            copy_keep;

  line_lock_t       [LockSlots-1:0]                mshr_lock;
  line_lock_t       [LockSlots-1:0]                mshr_unit_lock;
  line_lock_t                                      scrub_lock;
  logic                                            scrub_store_wake;
  line_lock_t       [LockSlots-1:0]                snp_lock;
  set_lock_t        [LockSlots-1:0]                snp_set_lock;
  inflight_t        [InflightSlots-1:0]            inflight;
  sdb_slot_t        [Cfg.StoreBufferEntries-1:0]   sdb_slot;

  // ===========================================================================
  // Data array
  // ===========================================================================

  logic             [1:0]                          ld_bank_valid;
  logic             [1:0]                          ld_bank_drop;
  logic             [1:0][BankBits-1:0]            ld_bank;
  logic             [1:0][row_bits(Cfg)-1:0]       ld_row;
  logic             [1:0]                          ld_dirty;
  paddr_t           [1:0]                          ld_addr;
  code_t            [1:0]                          ld_code;
  logic             [1:0]                          ld_syndrome_nz;
  logic             [1:0]                          ld_fix_valid;
  word_t            [1:0]                          ld_fix_data;
  logic             [1:0]                          ld_fix_corrected;
  logic             [1:0]                          ld_fix_uncorrectable;
  logic             [1:0]                          ld_fix_poison;
  logic             [1:0]                          ld_dirty_late;
  logic                                            sdb_rd_valid;
  logic             [BankBits-1:0]                 sdb_rd_bank;
  logic             [row_bits(Cfg)-1:0]            sdb_rd_row;
  logic                                            sdb_rd_grant;
  logic                                            sdb_rd_code_valid;
  code_t                                           sdb_rd_code;
  logic                                            sdb_wr_valid;
  logic             [BankBits-1:0]                 sdb_wr_bank;
  logic             [row_bits(Cfg)-1:0]            sdb_wr_row;
  code_t                                           sdb_wr_code;
  logic                                            sdb_wr_grant;
  sdb_slot_t                                       line_drain;

  logic             [LineReadPorts-1:0]            line_rd_valid;
  line_read_req_t   [LineReadPorts-1:0]            line_rd;
  logic             [LineReadPorts-1:0]            line_rd_ready;
  logic             [LineReadPorts-1:0]            line_rd_rsp_valid;
  line_read_rsp_t   [LineReadPorts-1:0]            line_rd_rsp;
  logic                                            line_wr_valid;
  line_write_req_t                                 line_wr;
  logic                                            line_wr_ready;
  logic                                            line_wr_done;
  set_t                                            scrub_set;
  way_t                                            scrub_way;
  line_state_t                                     scrub_state;
  logic                                            scrub_tag_valid;
  logic                                            scrub_tag_ready;
  logic                                            scrub_tag_rsp_valid;
  line_addr_t                                      scrub_tag_addr;
  logic                                            scrub_tag_error;
  logic                                            locate_valid;
  set_t                                            locate_set;
  way_t                                            locate_way;
  logic                                            locate_ready;
  logic                                            locate_rsp_valid;
  line_addr_t                                      locate_addr;
  logic                                            locate_tag_error;
  line_addr_t                                      sdb_rd_line;
  logic             [Banks-1:0]                    ld_bank_steal;

  // ===========================================================================
  // Tag and state arrays
  // ===========================================================================

  logic                                            victim_valid;
  victim_req_t                                     victim;
  logic                                            victim_ready;
  logic                                            victim_rsp_valid;
  victim_rsp_t                                     victim_rsp;
  logic                                            flush_valid;
  set_t                                            flush_set;
  way_t                                            flush_way;
  set_t             [LookupPorts-1:0]              state_set;
  line_state_t      [LookupPorts-1:0][Cfg.Ways-1:0] state_word;
  logic             [LookupPorts-1:0]              state_error;
  set_t                                            victim_set;
  line_state_t      [Cfg.Ways-1:0]                 victim_state;
  logic                                            tag_kill_valid;
  set_t                                            tag_kill_set;
  way_t                                            tag_kill_way;
  line_addr_t                                      tag_kill_addr;

  // ===========================================================================
  // Victim buffer, signatures and writeback buffer
  // ===========================================================================

  logic                                            sig_insert_valid;
  sig_insert_t                                     sig_insert;
  logic             [UpdatePorts-1:0]              txs_insert_valid;
  sig_insert_t      [UpdatePorts-1:0]              txs_insert;
  logic                                            vb_insert_valid;
  vb_insert_t                                      vb_insert;
  logic                                            vb_insert_ready;
  logic             [VbReadPorts-1:0]              vb_read_valid;
  line_addr_t       [VbReadPorts-1:0]              vb_read_addr;
  thread_t                                         vb_read_owner;
  logic             [VbReadPorts-1:0]              vb_read_ready;
  logic             [VbReadPorts-1:0]              vb_read_rsp_valid;
  line_read_rsp_t   [VbReadPorts-1:0]              vb_read_rsp;

  logic             [1:0]                          wb_alloc_valid;
  wb_alloc_t        [1:0]                          wb_alloc;
  logic             [1:0]                          wb_alloc_ready;
  line_addr_t       [SearchPorts-1:0]              search_addr;
  line_addr_t                                      search_poll_addr;
  logic             [SearchPorts-1:0]              search_hit;
  logic             [SearchPorts-1:0]              wb_search_hit;
  logic             [SearchPorts-1:0]              vb_search_hit;
  logic             [SearchPorts-1:0][Threads-1:0] vb_search_owner;
  logic                                            wb_lookup_valid;
  line_addr_t                                      wb_lookup_addr;
  logic                                            wb_lookup_hit;
  logic                                            wb_lookup_busy;
  logic                                            wb_read_valid;
  line_addr_t                                      wb_read_addr;
  logic                                            wb_read_rsp_valid;
  wb_search_rsp_t                                  wb_read_rsp;

  // ===========================================================================
  // Fabric side
  // ===========================================================================

  logic                                            mshr_fab_req_valid;
  fab_req_t                                        mshr_fab_req;
  logic                                            mshr_fab_req_ready;
  logic                                            mshr_fab_rsp_valid;
  fab_rsp_t                                        mshr_fab_rsp;
  logic                                            mshr_fab_rdat_valid;
  fab_rdat_t                                       mshr_fab_rdat;
  logic                                            wb_fab_req_valid;
  fab_req_t                                        wb_fab_req;
  logic                                            wb_fab_req_ready;
  logic                                            wb_fab_wdat_valid;
  fab_wdat_t                                       wb_fab_wdat;
  logic                                            wb_fab_wdat_ready;
  logic                                            wb_comp_valid;
  fab_id_t                                         wb_comp_id;
  logic                                            fab_fatal_valid;
  fab_id_t                                         fab_fatal_id;
  logic             [FabIdToken:0]                 fab_id_busy;
  logic                                            snp_valid;
  fab_snp_t                                        snp;
  logic                                            snp_credit_return;
  logic                                            srsp_valid;
  fab_srsp_t                                       srsp;
  logic                                            srsp_ready;
  logic                                            sdat_valid;
  fab_wdat_t                                       sdat;
  logic                                            sdat_ready;

  // ===========================================================================
  // RAS
  // ===========================================================================

  logic             [ErrSources-1:0]               err_valid;
  err_event_t       [ErrSources-1:0]               err;
  ras_ctrl_t                                       ras_ctrl;
  logic                                            inject_valid;
  inject_cmd_t                                     inject;
  logic             [InjectTargets-1:0]            inject_done;
  logic                                            retry_sent;
  logic                                            vb_inject_done;
  logic                                            sig_inject_done;

  assign inject_done[INJ_NONE] = 1'b0;
  assign inject_done[INJ_VB]   = vb_inject_done;
  assign inject_done[INJ_SIG]  = sig_inject_done;

  // ===========================================================================
  // Units
  // ===========================================================================

  stv_req #(
      .Cfg        (Cfg),
      .load_req_t (load_req_t),
      .load_rsp_t (load_rsp_t),
      .store_req_t(store_req_t)
  ) u_req (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .ld_req_valid_i        (ld_req_valid_i),
      .ld_req_ready_o        (ld_req_ready_o),
      .ld_req_i              (ld_req_i),
      .ld_rsp_valid_o        (ld_rsp_valid_o),
      .ld_rsp_o              (ld_rsp_o),
      .st_req_valid_i        (st_req_valid_i),
      .st_req_ready_o        (st_req_ready_o),
      .st_req_i              (st_req_i),
      .txop_valid_o          (txop_valid),
      .txop_o                (txop),
      .txop_ready_i          (txop_ready),
      .txop_done_i           (tx_rsp_valid_o),
      .thread_state_i        (thread_state),
      .thread_end_i          (thread_end),
      .flash_i               (flash),
      .store_empty_o         (store_empty),
      .lookup_valid_o        (lookup_valid[LookupSt:LookupLd0]),
      .lookup_req_o          (lookup_req[LookupSt:LookupLd0]),
      .lookup_rsp_i          (lookup_rsp[LookupSt:LookupLd0]),
      .vb_lookup_rsp_i       (vb_lookup_rsp[LookupSt:LookupLd0]),
      .sig_st_hit_i          (sig_st_hit),
      .update_valid_o        (update_valid[UpdateSt:UpdateLd0]),
      .update_o              (update[UpdateSt:UpdateLd0]),
      .abort_valid_o         (abort_valid[AbortSt:AbortLd0]),
      .abort_o               (abort_req[AbortSt:AbortLd0]),
      .miss_valid_o          (miss_valid),
      .miss_o                (miss),
      .miss_accept_i         (miss_accept),
      .wake_valid_i          (wake_valid),
      .wake_i                (wake),
      .wake_ready_o          (wake_ready),
      .mshr_store_wake_i     (mshr_store_wake || scrub_store_wake),
      .snp_store_wake_i      (snp_store_wake),
      .abt_store_wake_i      (abt_store_wake),
      .mshr_line_wake_valid_i(mshr_line_wake),
      .mshr_line_wake_addr_i (mshr_line_wake_addr),
      .line_wake_valid_i     (update_valid[UpdateMshr]),
      .line_wake_addr_i      (update[UpdateMshr].addr),
      .copy_valid_o          (copy_valid),
      .copy_o                (copy),
      .copy_ready_i          (copy_ready),
      .copy_done_i           (copy_done),
      .copy_live_o           (copy_live),
      .copy_owner_o          (copy_owner),
      .copy_keep_o           (copy_keep),
      .mshr_lock_i           (mshr_lock),
      .snp_lock_i            (snp_lock),
      .inflight_o            (inflight),
      .sdb_slot_o            (sdb_slot),
      .ld_bank_valid_o       (ld_bank_valid),
      .ld_bank_drop_o        (ld_bank_drop),
      .ld_bank_steal_i       (ld_bank_steal),
      .ld_bank_o             (ld_bank),
      .ld_row_o              (ld_row),
      .ld_dirty_o            (ld_dirty),
      .ld_addr_o             (ld_addr),
      .ld_code_i             (ld_code),
      .ld_syndrome_nz_i      (ld_syndrome_nz),
      .ld_fix_valid_i        (ld_fix_valid),
      .ld_fix_data_i         (ld_fix_data),
      .ld_fix_corrected_i    (ld_fix_corrected),
      .ld_fix_uncorrectable_i(ld_fix_uncorrectable),
      .ld_fix_poison_i       (ld_fix_poison),
      .ld_dirty_late_o       (ld_dirty_late),
      .sdb_rd_valid_o        (sdb_rd_valid),
      .sdb_rd_line_o         (sdb_rd_line),
      .sdb_rd_bank_o         (sdb_rd_bank),
      .sdb_rd_row_o          (sdb_rd_row),
      .sdb_rd_grant_i        (sdb_rd_grant),
      .sdb_rd_code_valid_i   (sdb_rd_code_valid),
      .sdb_rd_code_i         (sdb_rd_code),
      .sdb_wr_valid_o        (sdb_wr_valid),
      .sdb_wr_bank_o         (sdb_wr_bank),
      .sdb_wr_row_o          (sdb_wr_row),
      .sdb_wr_code_o         (sdb_wr_code),
      .sdb_wr_grant_i        (sdb_wr_grant),
      .line_drain_i          (line_drain)
  );

  stv_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .ld_bank_valid_i       (ld_bank_valid),
      .ld_bank_drop_i        (ld_bank_drop),
      .ld_bank_i             (ld_bank),
      .ld_row_i              (ld_row),
      .ld_dirty_i            (ld_dirty),
      .ld_addr_i             (ld_addr),
      .ld_code_o             (ld_code),
      .ld_syndrome_nz_o      (ld_syndrome_nz),
      .ld_fix_valid_o        (ld_fix_valid),
      .ld_fix_data_o         (ld_fix_data),
      .ld_fix_corrected_o    (ld_fix_corrected),
      .ld_fix_uncorrectable_o(ld_fix_uncorrectable),
      .ld_fix_poison_o       (ld_fix_poison),
      .ld_dirty_late_i       (ld_dirty_late),
      .ld_bank_steal_o       (ld_bank_steal),
      .sdb_rd_valid_i        (sdb_rd_valid),
      .sdb_rd_line_i         (sdb_rd_line),
      .sdb_rd_bank_i         (sdb_rd_bank),
      .sdb_rd_row_i          (sdb_rd_row),
      .sdb_rd_grant_o        (sdb_rd_grant),
      .sdb_rd_code_valid_o   (sdb_rd_code_valid),
      .sdb_rd_code_o         (sdb_rd_code),
      .sdb_wr_valid_i        (sdb_wr_valid),
      .sdb_wr_bank_i         (sdb_wr_bank),
      .sdb_wr_row_i          (sdb_wr_row),
      .sdb_wr_code_i         (sdb_wr_code),
      .sdb_wr_grant_o        (sdb_wr_grant),
      .sdb_slot_i            (sdb_slot),
      .line_drain_o          (line_drain),
      .line_rd_valid_i       (line_rd_valid),
      .line_rd_i             (line_rd),
      .line_rd_ready_o       (line_rd_ready),
      .line_rd_rsp_valid_o   (line_rd_rsp_valid),
      .line_rd_rsp_o         (line_rd_rsp),
      .line_wr_valid_i       (line_wr_valid),
      .line_wr_i             (line_wr),
      .line_wr_ready_o       (line_wr_ready),
      .line_wr_done_o        (line_wr_done),
      .scrub_set_o           (scrub_set),
      .scrub_way_o           (scrub_way),
      .scrub_state_i         (scrub_state),
      .scrub_tag_valid_o     (scrub_tag_valid),
      .scrub_tag_ready_i     (scrub_tag_ready),
      .scrub_tag_rsp_valid_i (scrub_tag_rsp_valid),
      .scrub_tag_addr_i      (scrub_tag_addr),
      .scrub_tag_error_i     (scrub_tag_error),
      .scrub_lock_o          (scrub_lock),
      .scrub_store_wake_o    (scrub_store_wake),
      .mshr_lock_i           (mshr_unit_lock),
      .snp_lock_i            (snp_lock),
      .update_valid_o        (update_valid[UpdateData]),
      .update_o              (update[UpdateData]),
      .abort_valid_o         (abort_valid[AbortData]),
      .abort_o               (abort_req[AbortData]),
      .thread_state_i        (thread_state),
      .flash_i               (flash),
      .ras_ctrl_i            (ras_ctrl),
      .inject_valid_i        (inject_valid),
      .inject_i              (inject),
      .inject_done_o         (inject_done[INJ_DATA]),
      .err_valid_o           (err_valid[ErrSrcData]),
      .err_o                 (err[ErrSrcData])
  );

  stv_tag #(
      .Cfg(Cfg)
  ) u_tag (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .lookup_valid_i    (lookup_valid),
      .lookup_req_i      (lookup_req),
      .lookup_rsp_o      (lookup_rsp),
      .victim_valid_i    (victim_valid),
      .victim_i          (victim),
      .victim_ready_o    (victim_ready),
      .victim_rsp_valid_o(victim_rsp_valid),
      .victim_rsp_o      (victim_rsp),
      .scrub_valid_i     (scrub_tag_valid),
      .scrub_set_i       (scrub_set),
      .scrub_way_i       (scrub_way),
      .scrub_ready_o     (scrub_tag_ready),
      .scrub_rsp_valid_o (scrub_tag_rsp_valid),
      .scrub_addr_o      (scrub_tag_addr),
      .scrub_tag_error_o (scrub_tag_error),
      .locate_valid_i    (locate_valid),
      .locate_set_i      (locate_set),
      .locate_way_i      (locate_way),
      .locate_ready_o    (locate_ready),
      .locate_rsp_valid_o(locate_rsp_valid),
      .locate_addr_o     (locate_addr),
      .locate_tag_error_o(locate_tag_error),
      .update_valid_i    (update_valid),
      .update_i          (update),
      .flash_i           (flash),
      .state_set_o       (state_set),
      .state_i           (state_word),
      .state_error_i     (state_error),
      .victim_set_o      (victim_set),
      .victim_state_i    (victim_state),
      .sdb_slot_i        (sdb_slot),
      .kill_valid_o      (tag_kill_valid),
      .kill_set_o        (tag_kill_set),
      .kill_way_o        (tag_kill_way),
      .kill_addr_o       (tag_kill_addr),
      .inject_valid_i    (inject_valid),
      .inject_i          (inject),
      .inject_done_o     (inject_done[INJ_TAG]),
      .err_valid_o       (err_valid[ErrSrcTag]),
      .err_o             (err[ErrSrcTag])
  );

  stv_txs #(
      .Cfg(Cfg)
  ) u_txs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .update_valid_i    (update_valid),
      .update_i          (update),
      .kill_valid_i      (tag_kill_valid),
      .kill_set_i        (tag_kill_set),
      .kill_way_i        (tag_kill_way),
      .kill_addr_i       (tag_kill_addr),
      .state_set_i       (state_set),
      .state_o           (state_word),
      .state_error_o     (state_error),
      .victim_set_i      (victim_set),
      .victim_state_o    (victim_state),
      .scrub_set_i       (scrub_set),
      .scrub_way_i       (scrub_way),
      .scrub_state_o     (scrub_state),
      .sig_insert_valid_o(txs_insert_valid),
      .sig_insert_o      (txs_insert),
      .flash_i           (flash),
      .copy_keep_i       (copy_keep),
      .thread_state_i    (thread_state),
      .abort_valid_o     (txs_abort_valid),
      .abort_o           (txs_abort),
      .parity_error_o    (txs_parity_error),
      .flush_valid_o     (flush_valid),
      .flush_set_o       (flush_set),
      .flush_way_o       (flush_way),
      .locate_valid_o    (locate_valid),
      .locate_set_o      (locate_set),
      .locate_way_o      (locate_way),
      .locate_ready_i    (locate_ready),
      .locate_rsp_valid_i(locate_rsp_valid),
      .locate_addr_i     (locate_addr),
      .locate_tag_error_i(locate_tag_error),
      .inject_valid_i    (inject_valid),
      .inject_i          (inject),
      .inject_done_o     (inject_done[INJ_STATE]),
      .err_valid_o       (err_valid[ErrSrcTxs]),
      .err_o             (err[ErrSrcTxs])
  );

  stv_abt #(
      .Cfg         (Cfg),
      .tx_rsp_t    (tx_rsp_t),
      .abort_note_t(abort_note_t)
  ) u_abt (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .txop_valid_i        (txop_valid),
      .txop_i              (txop),
      .txop_ready_o        (txop_ready),
      .tx_rsp_valid_o      (tx_rsp_valid_o),
      .tx_rsp_o            (tx_rsp_o),
      .abort_note_valid_o  (abort_valid_o),
      .abort_note_o        (abort_o),
      .abort_valid_i       (abort_valid),
      .abort_i             (abort_req),
      .txs_abort_valid_i   (txs_abort_valid),
      .txs_abort_i         (txs_abort),
      .txs_parity_error_i  (txs_parity_error),
      .store_empty_i       (store_empty),
      .thread_state_o      (thread_state),
      .thread_end_o        (thread_end),
      .flash_o             (flash),
      .store_wake_o        (abt_store_wake),
      .token_valid_o       (token_valid),
      .token_release_o     (token_release),
      .token_ready_i       (token_ready),
      .token_grant_i       (token_grant),
      .token_release_done_i(token_release_done),
      .tm_event_o          (tm_event)
  );

  stv_sig #(
      .Cfg(Cfg)
  ) u_sig (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .lookup_valid_i     (lookup_valid),
      .lookup_req_i       (lookup_req),
      .vb_lookup_rsp_o    (vb_lookup_rsp),
      .sig_st_hit_o       (sig_st_hit),
      .sig_snp_hit_o      (sig_snp_hit),
      .sig_insert_valid_i (sig_insert_valid),
      .sig_insert_i       (sig_insert),
      .txs_insert_valid_i (txs_insert_valid),
      .txs_insert_i       (txs_insert),
      .vb_insert_valid_i  (vb_insert_valid),
      .vb_insert_i        (vb_insert),
      .vb_insert_ready_o  (vb_insert_ready),
      .vb_read_valid_i    (vb_read_valid),
      .vb_read_addr_i     (vb_read_addr),
      .vb_read_owner_i    (vb_read_owner),
      .vb_read_ready_o    (vb_read_ready),
      .vb_read_rsp_valid_o(vb_read_rsp_valid),
      .vb_read_rsp_o      (vb_read_rsp),
      .vb_search_addr_i   (search_addr),
      .vb_search_hit_o    (vb_search_hit),
      .vb_search_owner_o  (vb_search_owner),
      .vb_drain_valid_o   (wb_alloc_valid[1]),
      .vb_drain_o         (wb_alloc[1]),
      .vb_drain_ready_i   (wb_alloc_ready[1]),
      .mshr_lock_i        (mshr_lock),
      .flash_i            (flash),
      .thread_state_i     (thread_state),
      .abort_valid_o      (abort_valid[AbortSig]),
      .abort_o            (abort_req[AbortSig]),
      .inject_valid_i     (inject_valid),
      .inject_i           (inject),
      .inject_done_o      (sig_inject_done),
      .err_valid_o        (err_valid[ErrSrcSig]),
      .err_o              (err[ErrSrcSig])
  );

  // The victim buffer shares the signature unit's injection handshake
  assign vb_inject_done = sig_inject_done;

  stv_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .miss_valid_i       (miss_valid),
      .miss_i             (miss),
      .miss_accept_o      (miss_accept),
      .lookup_rsp_i       (lookup_rsp[LookupSt:LookupLd0]),
      .vb_lookup_rsp_i    (vb_lookup_rsp[LookupSt:LookupLd0]),
      .wake_valid_o       (wake_valid),
      .wake_o             (wake),
      .wake_ready_i       (wake_ready),
      .store_wake_o       (mshr_store_wake),
      .line_wake_valid_o  (mshr_line_wake),
      .line_wake_addr_o   (mshr_line_wake_addr),
      .copy_valid_i       (copy_valid),
      .copy_i             (copy),
      .copy_ready_o       (copy_ready),
      .copy_live_i        (copy_live),
      .copy_done_o        (copy_done),
      .copy_keep_i        (copy_keep),
      .lock_o             (mshr_unit_lock),
      .snp_set_lock_i     (snp_set_lock),
      .victim_valid_o     (victim_valid),
      .victim_o           (victim),
      .victim_ready_i     (victim_ready),
      .victim_rsp_valid_i (victim_rsp_valid),
      .victim_rsp_i       (victim_rsp),
      .flush_valid_i      (flush_valid),
      .flush_set_i        (flush_set),
      .flush_way_i        (flush_way),
      .update_valid_o     (update_valid[UpdateMshr]),
      .update_o           (update[UpdateMshr]),
      .update_all_valid_i (update_valid),
      .update_all_i       (update),
      .line_rd_valid_o    (line_rd_valid[LineReadMshr]),
      .line_rd_o          (line_rd[LineReadMshr]),
      .line_rd_ready_i    (line_rd_ready[LineReadMshr]),
      .line_rd_rsp_valid_i(line_rd_rsp_valid[LineReadMshr]),
      .line_rd_rsp_i      (line_rd_rsp[LineReadMshr]),
      .line_wr_valid_o    (line_wr_valid),
      .line_wr_o          (line_wr),
      .line_wr_ready_i    (line_wr_ready),
      .line_wr_done_i     (line_wr_done),
      .wb_alloc_valid_o   (wb_alloc_valid[0]),
      .wb_alloc_o         (wb_alloc[0]),
      .wb_alloc_ready_i   (wb_alloc_ready[0]),
      .search_poll_addr_o (search_poll_addr),
      .search_hit_i       (search_hit),
      .search_owner_i     (vb_search_owner),
      .sig_insert_valid_o (sig_insert_valid),
      .sig_insert_o       (sig_insert),
      .vb_insert_valid_o  (vb_insert_valid),
      .vb_insert_o        (vb_insert),
      .vb_insert_ready_i  (vb_insert_ready),
      .vb_read_valid_o    (vb_read_valid[VbReadMshr]),
      .vb_read_addr_o     (vb_read_addr[VbReadMshr]),
      .vb_read_owner_o    (vb_read_owner),
      .vb_read_ready_i    (vb_read_ready[VbReadMshr]),
      .vb_read_rsp_valid_i(vb_read_rsp_valid[VbReadMshr]),
      .vb_read_rsp_i      (vb_read_rsp[VbReadMshr]),
      .fab_req_valid_o    (mshr_fab_req_valid),
      .fab_req_o          (mshr_fab_req),
      .fab_req_ready_i    (mshr_fab_req_ready),
      .fab_rsp_valid_i    (mshr_fab_rsp_valid),
      .fab_rsp_i          (mshr_fab_rsp),
      .fab_rdat_valid_i   (mshr_fab_rdat_valid),
      .fab_rdat_i         (mshr_fab_rdat),
      .fab_fatal_valid_i  (fab_fatal_valid),
      .fab_fatal_id_i     (fab_fatal_id),
      .fab_id_busy_i      (fab_id_busy),
      .thread_state_i     (thread_state),
      .flash_i            (flash),
      .abort_valid_o      (abort_valid[AbortMshr]),
      .abort_o            (abort_req[AbortMshr])
  );

  // The MSHRs raise no error events. A victim whose tag fails in every copy
  // is killed and logged by stv_tag before an install can take its way.
  assign err_valid[ErrSrcMshr] = 1'b0;
  assign err[ErrSrcMshr]       = '0;

  stv_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .alloc_valid_i       (wb_alloc_valid),
      .alloc_i             (wb_alloc),
      .alloc_ready_o       (wb_alloc_ready),
      .copy_owner_i        (copy_owner),
      .search_addr_i       (search_addr),
      .search_hit_o        (wb_search_hit),
      .snp_lookup_valid_i  (wb_lookup_valid),
      .snp_lookup_addr_i   (wb_lookup_addr),
      .snp_lookup_hit_o    (wb_lookup_hit),
      .snp_lookup_busy_o   (wb_lookup_busy),
      .snp_read_valid_i    (wb_read_valid),
      .snp_read_addr_i     (wb_read_addr),
      .snp_read_rsp_valid_o(wb_read_rsp_valid),
      .snp_read_rsp_o      (wb_read_rsp),
      .fab_req_valid_o     (wb_fab_req_valid),
      .fab_req_o           (wb_fab_req),
      .fab_req_ready_i     (wb_fab_req_ready),
      .fab_wdat_valid_o    (wb_fab_wdat_valid),
      .fab_wdat_o          (wb_fab_wdat),
      .fab_wdat_ready_i    (wb_fab_wdat_ready),
      .fab_comp_valid_i    (wb_comp_valid),
      .fab_comp_id_i       (wb_comp_id),
      .fab_fatal_valid_i   (fab_fatal_valid),
      .fab_fatal_id_i      (fab_fatal_id),
      .update_all_valid_i  (update_valid),
      .update_all_i        (update),
      .flash_i             (flash),
      .err_valid_o         (err_valid[ErrSrcWb]),
      .err_o               (err[ErrSrcWb])
  );

  stv_fab #(
      .Cfg       (Cfg),
      .fab_req_t (fab_req_t),
      .fab_wdat_t(fab_wdat_t),
      .fab_snp_t (fab_snp_t),
      .fab_srsp_t(fab_srsp_t),
      .fab_rsp_t (fab_rsp_t),
      .fab_rdat_t(fab_rdat_t)
  ) u_fab (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .fab_reset_o         (fab_reset_o),
      .fab_req_valid_o     (fab_req_valid_o),
      .fab_req_o           (fab_req_o),
      .fab_req_credit_i    (fab_req_credit_i),
      .fab_wdat_valid_o    (fab_wdat_valid_o),
      .fab_wdat_o          (fab_wdat_o),
      .fab_wdat_credit_i   (fab_wdat_credit_i),
      .fab_srsp_valid_o    (fab_srsp_valid_o),
      .fab_srsp_o          (fab_srsp_o),
      .fab_srsp_credit_i   (fab_srsp_credit_i),
      .fab_snp_valid_i     (fab_snp_valid_i),
      .fab_snp_i           (fab_snp_i),
      .fab_snp_credit_o    (fab_snp_credit_o),
      .fab_rsp_valid_i     (fab_rsp_valid_i),
      .fab_rsp_i           (fab_rsp_i),
      .fab_rdat_valid_i    (fab_rdat_valid_i),
      .fab_rdat_i          (fab_rdat_i),
      .mshr_req_valid_i    (mshr_fab_req_valid),
      .mshr_req_i          (mshr_fab_req),
      .mshr_req_ready_o    (mshr_fab_req_ready),
      .mshr_rsp_valid_o    (mshr_fab_rsp_valid),
      .mshr_rsp_o          (mshr_fab_rsp),
      .mshr_rdat_valid_o   (mshr_fab_rdat_valid),
      .mshr_rdat_o         (mshr_fab_rdat),
      .wb_req_valid_i      (wb_fab_req_valid),
      .wb_req_i            (wb_fab_req),
      .wb_req_ready_o      (wb_fab_req_ready),
      .wb_wdat_valid_i     (wb_fab_wdat_valid),
      .wb_wdat_i           (wb_fab_wdat),
      .wb_wdat_ready_o     (wb_fab_wdat_ready),
      .wb_comp_valid_o     (wb_comp_valid),
      .wb_comp_id_o        (wb_comp_id),
      .token_valid_i       (token_valid),
      .token_release_i     (token_release),
      .token_ready_o       (token_ready),
      .token_grant_o       (token_grant),
      .token_release_done_o(token_release_done),
      .snp_valid_o         (snp_valid),
      .snp_o               (snp),
      .snp_credit_return_i (snp_credit_return),
      .srsp_valid_i        (srsp_valid),
      .srsp_i              (srsp),
      .srsp_ready_o        (srsp_ready),
      .sdat_valid_i        (sdat_valid),
      .sdat_i              (sdat),
      .sdat_ready_o        (sdat_ready),
      .fatal_valid_o       (fab_fatal_valid),
      .fatal_id_o          (fab_fatal_id),
      .id_busy_o           (fab_id_busy),
      .ras_ctrl_i          (ras_ctrl),
      .err_valid_o         (err_valid[ErrSrcFab]),
      .err_o               (err[ErrSrcFab]),
      .flash_i             (flash)
  );

  stv_snp #(
      .Cfg       (Cfg),
      .fab_snp_t (fab_snp_t),
      .fab_srsp_t(fab_srsp_t),
      .fab_wdat_t(fab_wdat_t)
  ) u_snp (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .snp_valid_i        (snp_valid),
      .snp_i              (snp),
      .snp_credit_return_o(snp_credit_return),
      .lookup_valid_o     (lookup_valid[LookupSnp]),
      .lookup_req_o       (lookup_req[LookupSnp]),
      .lookup_rsp_i       (lookup_rsp[LookupSnp]),
      .vb_lookup_rsp_i    (vb_lookup_rsp[LookupSnp]),
      .sig_hit_i          (sig_snp_hit),
      .wb_lookup_valid_o  (wb_lookup_valid),
      .wb_lookup_addr_o   (wb_lookup_addr),
      .wb_lookup_hit_i    (wb_lookup_hit),
      .wb_lookup_busy_i   (wb_lookup_busy),
      .inflight_i         (inflight),
      .mshr_lock_i        (mshr_lock),
      .lock_o             (snp_lock),
      .set_lock_o         (snp_set_lock),
      .store_wake_o       (snp_store_wake),
      .thread_state_i     (thread_state),
      .flash_i            (flash),
      .abort_valid_o      (abort_valid[AbortSnp]),
      .abort_o            (abort_req[AbortSnp]),
      .update_valid_o     (update_valid[UpdateSnp]),
      .update_o           (update[UpdateSnp]),
      .line_rd_valid_o    (line_rd_valid[LineReadSnp]),
      .line_rd_o          (line_rd[LineReadSnp]),
      .line_rd_ready_i    (line_rd_ready[LineReadSnp]),
      .line_rd_rsp_valid_i(line_rd_rsp_valid[LineReadSnp]),
      .line_rd_rsp_i      (line_rd_rsp[LineReadSnp]),
      .vb_read_valid_o    (vb_read_valid[VbReadSnp]),
      .vb_read_addr_o     (vb_read_addr[VbReadSnp]),
      .vb_read_ready_i    (vb_read_ready[VbReadSnp]),
      .vb_read_rsp_valid_i(vb_read_rsp_valid[VbReadSnp]),
      .vb_read_rsp_i      (vb_read_rsp[VbReadSnp]),
      .wb_read_valid_o    (wb_read_valid),
      .wb_read_addr_o     (wb_read_addr),
      .wb_read_rsp_valid_i(wb_read_rsp_valid),
      .wb_read_rsp_i      (wb_read_rsp),
      .srsp_valid_o       (srsp_valid),
      .srsp_o             (srsp),
      .srsp_ready_i       (srsp_ready),
      .sdat_valid_o       (sdat_valid),
      .sdat_o             (sdat),
      .sdat_ready_i       (sdat_ready),
      .retry_sent_o       (retry_sent)
  );

  // A miss waits for a writeback in the buffer or for a committed
  // victim-buffer line that has not yet drained. The miss lines are searched
  // from the pipes' miss flops in the cycle of the miss, and the answers reach
  // stv_mshr from flops in the cycle of its registered placement.
  always_comb begin
    search_addr[SearchLd0]  = miss[0].addr[PaddrBits-1:OffsetBits];
    search_addr[SearchLd1]  = miss[1].addr[PaddrBits-1:OffsetBits];
    search_addr[SearchSt]   = miss[2].addr[PaddrBits-1:OffsetBits];
    search_addr[SearchPoll] = search_poll_addr;
  end

  assign search_hit = wb_search_hit | vb_search_hit;

  // The scrubber publishes its lock in the slot the MSHR unit leaves free
  always_comb begin
    mshr_lock = mshr_unit_lock;
    mshr_lock[LockSlotScrub] = scrub_lock;
  end

  stv_ras #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_ras (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .irq_o        (irq_o),
      .err_valid_i  (err_valid),
      .err_i        (err),
      .tm_event_i   (tm_event),
      .retry_sent_i (retry_sent),
      .ras_ctrl_o   (ras_ctrl),
      .inject_valid_o(inject_valid),
      .inject_o     (inject),
      .inject_done_i(inject_done)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_scrub_lock_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_n) !mshr_unit_lock[LockSlotScrub].valid);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
