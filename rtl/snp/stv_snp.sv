// =============================================================================
// stv_snp.sv : Snoop pipeline and conflict detection
// =============================================================================

module stv_snp
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg        = StvDefaultCfg,
    parameter type      fab_snp_t  = stv_pkg::fab_snp_t,
    parameter type      fab_srsp_t = stv_pkg::fab_srsp_t,
    parameter type      fab_wdat_t = stv_pkg::fab_wdat_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,

    // Snoops in, credits back
    input  logic                                             snp_valid_i,
    input  fab_snp_t                                         snp_i,
    output logic                                             snp_credit_return_o,

    // Lookup on the snoop port (tag, state, victim buffer, signatures)
    output logic                                             lookup_valid_o,
    output lookup_req_t                                      lookup_req_o,
    input  lookup_rsp_t                                      lookup_rsp_i,
    input  vb_lookup_rsp_t                                   vb_lookup_rsp_i,
    input  logic             [Threads-1:0]                   sig_hit_i,
    output logic                                             wb_lookup_valid_o,
    output line_addr_t                                       wb_lookup_addr_o,
    input  logic                                             wb_lookup_hit_i,

    // Cross-pipe compares and interlocks
    input  inflight_t        [InflightSlots-1:0]             inflight_i,
    input  line_lock_t       [LockSlots-1:0]                 mshr_lock_i,
    output line_lock_t       [LockSlots-1:0]                 lock_o,
    output set_lock_t        [LockSlots-1:0]                 set_lock_o,
    output logic                                             store_wake_o,

    // Conflicts
    input  thread_state_t    [Threads-1:0]                   thread_state_i,
    input  flash_t                                           flash_i,
    output logic                                             abort_valid_o,
    output abort_req_t                                       abort_o,

    // Action
    output logic                                             update_valid_o,
    output line_update_t                                     update_o,
    output logic                                             line_rd_valid_o,
    output line_read_req_t                                   line_rd_o,
    input  logic                                             line_rd_ready_i,
    input  logic                                             line_rd_rsp_valid_i,
    input  line_read_rsp_t                                   line_rd_rsp_i,
    output logic                                             vb_read_valid_o,
    output line_addr_t                                       vb_read_addr_o,
    input  logic                                             vb_read_ready_i,
    input  logic                                             vb_read_rsp_valid_i,
    input  line_read_rsp_t                                   vb_read_rsp_i,
    output logic                                             wb_read_valid_o,
    output line_addr_t                                       wb_read_addr_o,
    input  logic                                             wb_read_rsp_valid_i,
    input  wb_search_rsp_t                                   wb_read_rsp_i,

    // Responses
    output logic                                             srsp_valid_o,
    output fab_srsp_t                                        srsp_o,
    input  logic                                             srsp_ready_i,
    output logic                                             sdat_valid_o,
    output fab_wdat_t                                        sdat_o,
    input  logic                                             sdat_ready_i,
    output logic                                             retry_sent_o
);

endmodule
