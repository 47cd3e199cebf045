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
    input  logic                                             clk_i,
    input  logic                                             rst_ni,

    // Core load ports
    input  logic             [1:0]                           ld_req_valid_i,
    output logic             [1:0]                           ld_req_ready_o,
    input  load_req_t        [1:0]                           ld_req_i,
    output logic             [1:0]                           ld_rsp_valid_o,
    output load_rsp_t        [1:0]                           ld_rsp_o,

    // Core store port
    input  logic                                             st_req_valid_i,
    output logic             [Threads-1:0]                   st_req_ready_o,
    input  store_req_t                                       st_req_i,

    // TX operations and thread state
    output logic                                             txop_valid_o,
    output txop_req_t                                        txop_o,
    input  logic                                             txop_ready_i,
    input  logic             [Threads-1:0]                   txop_done_i,
    input  thread_state_t    [Threads-1:0]                   thread_state_i,
    input  flash_t                                           flash_i,
    output logic             [Threads-1:0]                   store_empty_o,

    // Lookups (LD0, LD1, ST), answered one cycle later
    output logic             [2:0]                           lookup_valid_o,
    output lookup_req_t      [2:0]                           lookup_req_o,
    input  lookup_rsp_t      [2:0]                           lookup_rsp_i,
    input  vb_lookup_rsp_t   [2:0]                           vb_lookup_rsp_i,
    input  logic             [Threads-1:0]                   sig_st_hit_i,

    // Line state updates and abort requests (LD0, LD1, ST)
    output logic             [2:0]                           update_valid_o,
    output line_update_t     [2:0]                           update_o,
    output logic             [2:0]                           abort_valid_o,
    output abort_req_t       [2:0]                           abort_o,

    // Misses and wakes
    output logic             [2:0]                           miss_valid_o,
    output miss_req_t        [2:0]                           miss_o,
    input  logic             [2:0]                           miss_accept_i,
    input  logic             [1:0]                           wake_valid_i,
    input  load_wake_t       [1:0]                           wake_i,
    output logic             [1:0]                           wake_ready_o,
    input  logic                                             mshr_store_wake_i,
    input  logic                                             snp_store_wake_i,
    input  logic                                             abt_store_wake_i,

    // Clean copy before speculation
    output logic                                             copy_valid_o,
    output copy_req_t                                        copy_o,
    input  logic                                             copy_ready_i,

    // Interlocks
    input  line_lock_t       [LockSlots-1:0]                 mshr_lock_i,
    input  line_lock_t       [LockSlots-1:0]                 snp_lock_i,
    output inflight_t        [InflightSlots-1:0]             inflight_o,
    output sdb_slot_t        [Cfg.StoreBufferEntries-1:0]    sdb_slot_o,

    // Load bank reads
    output logic             [1:0]                           ld_bank_valid_o,
    output logic             [1:0][BankBits-1:0]             ld_bank_o,
    output logic             [1:0][row_bits(Cfg)-1:0]        ld_row_o,
    output logic             [1:0]                           ld_dirty_o,
    input  code_t            [1:0]                           ld_code_i,
    input  logic             [1:0]                           ld_syndrome_nz_i,
    input  logic             [1:0]                           ld_fix_valid_i,
    input  word_t            [1:0]                           ld_fix_data_i,
    input  logic             [1:0]                           ld_fix_corrected_i,
    input  logic             [1:0]                           ld_fix_uncorrectable_i,
    input  logic             [1:0]                           ld_fix_poison_i,

    // Store data buffer bank access
    output logic                                             sdb_rd_valid_o,
    output logic             [BankBits-1:0]                  sdb_rd_bank_o,
    output logic             [row_bits(Cfg)-1:0]             sdb_rd_row_o,
    input  logic                                             sdb_rd_grant_i,
    input  code_t                                            sdb_rd_code_i,
    output logic                                             sdb_wr_valid_o,
    output logic             [BankBits-1:0]                  sdb_wr_bank_o,
    output logic             [row_bits(Cfg)-1:0]             sdb_wr_row_o,
    output code_t                                            sdb_wr_code_o,
    input  logic                                             sdb_wr_grant_i,
    input  sdb_slot_t                                        line_drain_i
);

endmodule
