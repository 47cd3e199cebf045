// =============================================================================
// stv_txs_lookup.sv : Registered state-word reads by set
// =============================================================================

module stv_txs_lookup
  import stv_pkg::*;
#(
    parameter stv_cfg_t    Cfg   = StvDefaultCfg,
    parameter int unsigned Ports = LookupPorts
) (
    input logic clk_i,
    input logic rst_ni,

    // Words as the next edge stores them, and the sets that will fail parity
    input line_state_t [Cfg.Sets-1:0][Cfg.Ways-1:0] words_i,
    input logic        [Cfg.Sets-1:0]               set_bad_i,

    // State word reads
    input  set_t        [Ports-1:0]               state_set_i,
    output line_state_t [Ports-1:0][Cfg.Ways-1:0] state_o,
    output logic        [Ports-1:0]               state_error_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SetBits = set_bits(Cfg);

  typedef logic [SetBits-1:0] set_index_t;

  // Set fields are sized for the largest configuration
  // verilator lint_off UNUSEDSIGNAL
  function automatic set_index_t set_of(set_t set);
    return set[SetBits-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Read ports
  // ===========================================================================

  // The read set arrives one cycle ahead of its use. The words of that set
  // are taken from the next-state planes, which already hold every update,
  // kill, flash and injected flip of the cycle, so the registers give the
  // words that the state flops hold in the next cycle.
  for (genvar port = 0; port < Ports; port++) begin : gen_read
    set_index_t                 set;
    line_state_t [Cfg.Ways-1:0] word_q;
    logic                       error_q;

    assign set = set_of(state_set_i[port]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        word_q  <= '0;
        error_q <= 1'b0;
      end else begin
        word_q  <= words_i[set];
        error_q <= set_bad_i[set];
      end
    end

    assign state_o[port]       = word_q;
    assign state_error_o[port] = error_q;
  end

endmodule
