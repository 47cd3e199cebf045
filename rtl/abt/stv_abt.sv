// =============================================================================
// stv_abt.sv : Commit and abort sequencer
// =============================================================================

module stv_abt
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg          = StvDefaultCfg,
    parameter type      tx_rsp_t     = stv_pkg::tx_rsp_t,
    parameter type      abort_note_t = stv_pkg::abort_note_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,

    // TX operations in program order
    input  logic                                             txop_valid_i,
    input  txop_req_t                                        txop_i,
    output logic                                             txop_ready_o,
    output logic             [Threads-1:0]                   tx_rsp_valid_o,
    output tx_rsp_t          [Threads-1:0]                   tx_rsp_o,
    output logic             [Threads-1:0]                   abort_note_valid_o,
    output abort_note_t      [Threads-1:0]                   abort_note_o,

    // Abort requests
    input  logic             [AbortSources-1:0]              abort_valid_i,
    input  abort_req_t       [AbortSources-1:0]              abort_i,
    input  logic             [Threads-1:0]                   txs_abort_valid_i,
    input  abort_req_t       [Threads-1:0]                   txs_abort_i,

    // Thread state and flash
    input  logic             [Threads-1:0]                   store_empty_i,
    output thread_state_t    [Threads-1:0]                   thread_state_o,
    output flash_t                                           flash_o,
    output logic                                             store_wake_o,

    // Escalation token
    output logic                                             token_valid_o,
    output logic                                             token_release_o,
    input  logic                                             token_ready_i,
    input  logic                                             token_grant_i,
    input  logic                                             token_release_done_i,

    // Events
    output tm_event_t                                        tm_event_o
);

endmodule
