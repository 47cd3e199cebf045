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
    input  logic                                             clk_i,
    input  logic                                             rst_ni,

    // Lookups (LD0, LD1, ST, SNP), answered one cycle later
    input  logic             [LookupPorts-1:0]               lookup_valid_i,
    input  lookup_req_t      [LookupPorts-1:0]               lookup_req_i,
    output vb_lookup_rsp_t   [LookupPorts-1:0]               vb_lookup_rsp_o,
    output logic             [Threads-1:0]                   sig_st_hit_o,
    output logic             [Threads-1:0]                   sig_snp_hit_o,

    // Read-set evictions
    input  logic                                             sig_insert_valid_i,
    input  sig_insert_t                                      sig_insert_i,

    // Write-set evictions
    input  logic                                             vb_insert_valid_i,
    input  vb_insert_t                                       vb_insert_i,
    output logic                                             vb_insert_ready_o,

    // Entry reads (MSHR swap-back, snoop); each read frees its entry
    input  logic             [VbReadPorts-1:0]               vb_read_valid_i,
    input  line_addr_t       [VbReadPorts-1:0]               vb_read_addr_i,
    output logic             [VbReadPorts-1:0]               vb_read_ready_o,
    output logic             [VbReadPorts-1:0]               vb_read_rsp_valid_o,
    output line_read_rsp_t   [VbReadPorts-1:0]               vb_read_rsp_o,

    // Committed entries drain to the writeback buffer
    output logic                                             vb_drain_valid_o,
    output wb_alloc_t                                        vb_drain_o,
    input  logic                                             vb_drain_ready_i,

    // Flash and capacity aborts
    input  flash_t                                           flash_i,
    input  thread_state_t    [Threads-1:0]                   thread_state_i,
    output logic                                             abort_valid_o,
    output abort_req_t                                       abort_o,

    // RAS
    input  logic                                             inject_valid_i,
    input  inject_cmd_t                                      inject_i,
    output logic                                             inject_done_o,
    output logic                                             err_valid_o,
    output err_event_t                                       err_o
);

endmodule
