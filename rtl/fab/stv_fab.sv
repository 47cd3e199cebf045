// =============================================================================
// stv_fab.sv : Fabric channels, credits and timeouts
// =============================================================================

module stv_fab
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg        = StvDefaultCfg,
    parameter type      fab_req_t  = stv_pkg::fab_req_t,
    parameter type      fab_wdat_t = stv_pkg::fab_wdat_t,
    parameter type      fab_snp_t  = stv_pkg::fab_snp_t,
    parameter type      fab_srsp_t = stv_pkg::fab_srsp_t,
    parameter type      fab_rsp_t  = stv_pkg::fab_rsp_t,
    parameter type      fab_rdat_t = stv_pkg::fab_rdat_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,

    // Fabric port
    output logic                                             fab_reset_o,
    output logic                                             fab_req_valid_o,
    output fab_req_t                                         fab_req_o,
    input  logic                                             fab_req_credit_i,
    output logic                                             fab_wdat_valid_o,
    output fab_wdat_t                                        fab_wdat_o,
    input  logic                                             fab_wdat_credit_i,
    output logic                                             fab_srsp_valid_o,
    output fab_srsp_t                                        fab_srsp_o,
    input  logic                                             fab_srsp_credit_i,
    input  logic                                             fab_snp_valid_i,
    input  fab_snp_t                                         fab_snp_i,
    output logic                                             fab_snp_credit_o,
    input  logic                                             fab_rsp_valid_i,
    input  fab_rsp_t                                         fab_rsp_i,
    input  logic                                             fab_rdat_valid_i,
    input  fab_rdat_t                                        fab_rdat_i,

    // MSHR requests and answers
    input  logic                                             mshr_req_valid_i,
    input  fab_req_t                                         mshr_req_i,
    output logic                                             mshr_req_ready_o,
    output logic                                             mshr_rsp_valid_o,
    output fab_rsp_t                                         mshr_rsp_o,
    output logic                                             mshr_rdat_valid_o,
    output fab_rdat_t                                        mshr_rdat_o,

    // Writeback requests, data and completions
    input  logic                                             wb_req_valid_i,
    input  fab_req_t                                         wb_req_i,
    output logic                                             wb_req_ready_o,
    input  logic                                             wb_wdat_valid_i,
    input  fab_wdat_t                                        wb_wdat_i,
    output logic                                             wb_wdat_ready_o,
    output logic                                             wb_comp_valid_o,
    output fab_id_t                                          wb_comp_id_o,

    // Escalation token
    input  logic                                             token_valid_i,
    input  logic                                             token_release_i,
    output logic                                             token_ready_o,
    output logic                                             token_grant_o,
    output logic                                             token_release_done_o,

    // Snoops, snoop responses and snoop data
    output logic                                             snp_valid_o,
    output fab_snp_t                                         snp_o,
    input  logic                                             snp_credit_return_i,
    input  logic                                             srsp_valid_i,
    input  fab_srsp_t                                        srsp_i,
    output logic                                             srsp_ready_o,
    input  logic                                             sdat_valid_i,
    input  fab_wdat_t                                        sdat_i,
    output logic                                             sdat_ready_o,

    // Second timeouts
    output logic                                             fatal_valid_o,
    output fab_id_t                                          fatal_id_o,

    // RAS
    input  ras_ctrl_t                                        ras_ctrl_i,
    output logic                                             err_valid_o,
    output err_event_t                                       err_o
);

endmodule
