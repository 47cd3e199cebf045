// =============================================================================
// stv_txs.sv : Line state words and transactional bits
// =============================================================================

module stv_txs
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,

    // Line state updates
    input  logic             [UpdatePorts-1:0]               update_valid_i,
    input  line_update_t     [UpdatePorts-1:0]               update_i,

    // State word reads
    input  set_t             [LookupPorts-1:0]               state_set_i,
    output line_state_t      [LookupPorts-1:0][Cfg.Ways-1:0] state_o,
    output logic             [LookupPorts-1:0]               state_error_o,
    input  set_t                                             victim_set_i,
    output line_state_t      [Cfg.Ways-1:0]                  victim_state_o,
    input  set_t                                             scrub_set_i,
    input  way_t                                             scrub_way_i,
    output line_state_t                                      scrub_state_o,

    // Flash operations and thread state
    input  flash_t                                           flash_i,
    input  thread_state_t    [Threads-1:0]                   thread_state_i,
    output logic             [Threads-1:0]                   abort_valid_o,
    output abort_req_t       [Threads-1:0]                   abort_o,

    // RAS
    input  logic                                             inject_valid_i,
    input  inject_cmd_t                                      inject_i,
    output logic                                             inject_done_o,
    output logic                                             err_valid_o,
    output err_event_t                                       err_o
);

endmodule
