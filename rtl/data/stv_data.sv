// =============================================================================
// stv_data.sv : Banked data array, SECDED and scrubber
// =============================================================================

module stv_data
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg              = StvDefaultCfg,
    parameter type      line_read_req_t  = stv_pkg::line_read_req_t,
    parameter type      line_read_rsp_t  = stv_pkg::line_read_rsp_t,
    parameter type      line_write_req_t = stv_pkg::line_write_req_t
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,

    // Load bank reads
    input  logic             [1:0]                           ld_bank_valid_i,
    input  logic             [1:0][BankBits-1:0]             ld_bank_i,
    input  logic             [1:0][row_bits(Cfg)-1:0]        ld_row_i,
    input  logic             [1:0]                           ld_dirty_i,
    output code_t            [1:0]                           ld_code_o,
    output logic             [1:0]                           ld_syndrome_nz_o,
    output logic             [1:0]                           ld_fix_valid_o,
    output word_t            [1:0]                           ld_fix_data_o,
    output logic             [1:0]                           ld_fix_corrected_o,
    output logic             [1:0]                           ld_fix_uncorrectable_o,
    output logic             [1:0]                           ld_fix_poison_o,

    // Store data buffer bank access
    input  logic                                             sdb_rd_valid_i,
    input  logic             [BankBits-1:0]                  sdb_rd_bank_i,
    input  logic             [row_bits(Cfg)-1:0]             sdb_rd_row_i,
    output logic                                             sdb_rd_grant_o,
    output code_t                                            sdb_rd_code_o,
    input  logic                                             sdb_wr_valid_i,
    input  logic             [BankBits-1:0]                  sdb_wr_bank_i,
    input  logic             [row_bits(Cfg)-1:0]             sdb_wr_row_i,
    input  code_t                                            sdb_wr_code_i,
    output logic                                             sdb_wr_grant_o,
    input  sdb_slot_t        [Cfg.StoreBufferEntries-1:0]    sdb_slot_i,
    output sdb_slot_t                                        line_drain_o,

    // Whole-line reads (MSHR, snoop)
    input  logic             [LineReadPorts-1:0]             line_rd_valid_i,
    input  line_read_req_t   [LineReadPorts-1:0]             line_rd_i,
    output logic             [LineReadPorts-1:0]             line_rd_ready_o,
    output logic             [LineReadPorts-1:0]             line_rd_rsp_valid_o,
    output line_read_rsp_t   [LineReadPorts-1:0]             line_rd_rsp_o,

    // Whole-line write (install)
    input  logic                                             line_wr_valid_i,
    input  line_write_req_t                                  line_wr_i,
    output logic                                             line_wr_ready_o,
    output logic                                             line_wr_done_o,

    // Scrubber
    output set_t                                             scrub_set_o,
    output way_t                                             scrub_way_o,
    input  line_state_t                                      scrub_state_i,
    output logic                                             update_valid_o,
    output line_update_t                                     update_o,
    output logic                                             abort_valid_o,
    output abort_req_t                                       abort_o,
    input  thread_state_t    [Threads-1:0]                   thread_state_i,

    // RAS
    input  ras_ctrl_t                                        ras_ctrl_i,
    input  logic                                             inject_valid_i,
    input  inject_cmd_t                                      inject_i,
    output logic                                             inject_done_o,
    output logic                                             err_valid_o,
    output err_event_t                                       err_o
);

endmodule
