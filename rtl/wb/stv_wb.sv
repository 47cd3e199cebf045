// =============================================================================
// stv_wb.sv : Writeback buffer
// =============================================================================

module stv_wb
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg        = StvDefaultCfg,
    parameter type      wb_alloc_t = stv_pkg::wb_alloc_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,

    // Allocation (0: MSHR evictions and copies, 1: victim-buffer drain)
    input  logic             [1:0]                           alloc_valid_i,
    input  wb_alloc_t        [1:0]                           alloc_i,
    output logic             [1:0]                           alloc_ready_o,

    // Miss search
    input  line_addr_t                                       search_addr_i,
    output logic                                             search_hit_o,

    // Snoop lookup (answered one cycle later) and data read
    input  logic                                             snp_lookup_valid_i,
    input  line_addr_t                                       snp_lookup_addr_i,
    output logic                                             snp_lookup_hit_o,
    input  logic                                             snp_read_valid_i,
    input  line_addr_t                                       snp_read_addr_i,
    output logic                                             snp_read_rsp_valid_o,
    output wb_search_rsp_t                                   snp_read_rsp_o,

    // Fabric
    output logic                                             fab_req_valid_o,
    output fab_req_t                                         fab_req_o,
    input  logic                                             fab_req_ready_i,
    output logic                                             fab_wdat_valid_o,
    output fab_wdat_t                                        fab_wdat_o,
    input  logic                                             fab_wdat_ready_i,
    input  logic                                             fab_comp_valid_i,
    input  fab_id_t                                          fab_comp_id_i,
    input  logic                                             fab_fatal_valid_i,
    input  fab_id_t                                          fab_fatal_id_i,

    // RAS
    output logic                                             err_valid_o,
    output err_event_t                                       err_o
);

endmodule
