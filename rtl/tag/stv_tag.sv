// =============================================================================
// stv_tag.sv : Tag copies, PLRU and victim choice
// =============================================================================

module stv_tag
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg            = StvDefaultCfg,
    parameter type      lookup_req_t   = stv_pkg::lookup_req_t,
    parameter type      lookup_rsp_t   = stv_pkg::lookup_rsp_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,

    // Lookups (LD0, LD1, ST, SNP), answered one cycle later
    input  logic             [LookupPorts-1:0]               lookup_valid_i,
    input  lookup_req_t      [LookupPorts-1:0]               lookup_req_i,
    output lookup_rsp_t      [LookupPorts-1:0]               lookup_rsp_o,

    // Victim choice for installs, on the snoop copy when it is idle
    input  logic                                             victim_valid_i,
    input  victim_req_t                                      victim_i,
    output logic                                             victim_ready_o,
    output logic                                             victim_rsp_valid_o,
    output victim_rsp_t                                      victim_rsp_o,

    // Line state updates (tag written on install)
    input  logic             [UpdatePorts-1:0]               update_valid_i,
    input  line_update_t     [UpdatePorts-1:0]               update_i,

    // State words from stv_txs
    output set_t             [LookupPorts-1:0]               state_set_o,
    input  line_state_t      [LookupPorts-1:0][Cfg.Ways-1:0] state_i,
    input  logic             [LookupPorts-1:0]               state_error_i,
    output set_t                                             victim_set_o,
    input  line_state_t      [Cfg.Ways-1:0]                  victim_state_i,
    input  sdb_slot_t        [Cfg.StoreBufferEntries-1:0]    sdb_slot_i,

    // RAS
    input  logic                                             inject_valid_i,
    input  inject_cmd_t                                      inject_i,
    output logic                                             inject_done_o,
    output logic                                             err_valid_o,
    output err_event_t                                       err_o
);

endmodule
