// =============================================================================
// stv_mshr.sv : Miss handling, fill install and eviction
// =============================================================================

module stv_mshr
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg        = StvDefaultCfg,
    parameter type      miss_req_t = stv_pkg::miss_req_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,

    // Misses from the pipes (LD0, LD1, ST)
    input  logic             [2:0]                           miss_valid_i,
    input  miss_req_t        [2:0]                           miss_i,
    output logic             [2:0]                           miss_accept_o,

    // Filled load targets issued again, parked stores woken
    output logic             [1:0]                           wake_valid_o,
    output load_wake_t       [1:0]                           wake_o,
    input  logic             [1:0]                           wake_ready_i,
    output logic                                             store_wake_o,

    // Clean copy before speculation
    input  logic                                             copy_valid_i,
    input  copy_req_t                                        copy_i,
    output logic                                             copy_ready_o,

    // Interlocks
    output line_lock_t       [LockSlots-1:0]                 lock_o,
    input  set_lock_t        [LockSlots-1:0]                 snp_set_lock_i,

    // Victim choice and line state
    output logic                                             victim_valid_o,
    output victim_req_t                                      victim_o,
    input  logic                                             victim_ready_i,
    input  logic                                             victim_rsp_valid_i,
    input  victim_rsp_t                                      victim_rsp_i,
    output logic                                             update_valid_o,
    output line_update_t                                     update_o,

    // Data array
    output logic                                             line_rd_valid_o,
    output line_read_req_t                                   line_rd_o,
    input  logic                                             line_rd_ready_i,
    input  logic                                             line_rd_rsp_valid_i,
    input  line_read_rsp_t                                   line_rd_rsp_i,
    output logic                                             line_wr_valid_o,
    output line_write_req_t                                  line_wr_o,
    input  logic                                             line_wr_ready_i,
    input  logic                                             line_wr_done_i,

    // Writeback buffer
    output logic                                             wb_alloc_valid_o,
    output wb_alloc_t                                        wb_alloc_o,
    input  logic                                             wb_alloc_ready_i,
    output line_addr_t                                       wb_search_addr_o,
    input  logic                                             wb_search_hit_i,

    // Signatures and victim buffer
    output logic                                             sig_insert_valid_o,
    output sig_insert_t                                      sig_insert_o,
    output logic                                             vb_insert_valid_o,
    output vb_insert_t                                       vb_insert_o,
    input  logic                                             vb_insert_ready_i,
    output logic                                             vb_read_valid_o,
    output line_addr_t                                       vb_read_addr_o,
    input  logic                                             vb_read_ready_i,
    input  logic                                             vb_read_rsp_valid_i,
    input  line_read_rsp_t                                   vb_read_rsp_i,

    // Fabric
    output logic                                             fab_req_valid_o,
    output fab_req_t                                         fab_req_o,
    input  logic                                             fab_req_ready_i,
    input  logic                                             fab_rsp_valid_i,
    input  fab_rsp_t                                         fab_rsp_i,
    input  logic                                             fab_rdat_valid_i,
    input  fab_rdat_t                                        fab_rdat_i,
    input  logic                                             fab_fatal_valid_i,
    input  fab_id_t                                          fab_fatal_id_i,

    // Transactional state
    input  thread_state_t    [Threads-1:0]                   thread_state_i,
    input  flash_t                                           flash_i,
    output logic                                             abort_valid_o,
    output abort_req_t                                       abort_o,

    // RAS
    output logic                                             err_valid_o,
    output err_event_t                                       err_o
);

endmodule
