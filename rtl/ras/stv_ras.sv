// =============================================================================
// stv_ras.sv : APB registers, error log and injection
// =============================================================================

module stv_ras
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg       = StvDefaultCfg,
    parameter type      apb_req_t = stv_pkg::apb_req_t,
    parameter type      apb_rsp_t = stv_pkg::apb_rsp_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,

    // APB
    input  apb_req_t                                         apb_req_i,
    output apb_rsp_t                                         apb_rsp_o,
    output logic                                             irq_o,

    // Events
    input  logic             [ErrSources-1:0]                err_valid_i,
    input  err_event_t       [ErrSources-1:0]                err_i,
    input  tm_event_t                                        tm_event_i,
    input  logic                                             retry_sent_i,

    // Control and injection
    output ras_ctrl_t                                        ras_ctrl_o,
    output logic                                             inject_valid_o,
    output inject_cmd_t                                      inject_o,
    input  logic             [InjectTargets-1:0]             inject_done_i
);

endmodule
