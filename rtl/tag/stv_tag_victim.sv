// =============================================================================
// stv_tag_victim.sv : Transaction-aware victim way choice
// =============================================================================

module stv_tag_victim
  import stv_pkg::*;
#(
    parameter int unsigned Ways = 8
) (
    input  line_state_t [        Ways-1:0] state_i,
    input  logic        [        Ways-2:0] plru_i,
    input  logic        [        Ways-1:0] blocked_i,
    output logic                           found_o,
    output logic        [$clog2(Ways)-1:0] way_o
);

  localparam int unsigned WayBits = $clog2(Ways);

  typedef logic [Ways-1:0] mask_t;

  // Walk the tree towards the PLRU side, turning away from a half that holds
  // no candidate
  function automatic logic [WayBits-1:0] walk(logic [Ways-2:0] bits, mask_t candidates);
    int unsigned node;
    int unsigned base;
    int unsigned size;
    logic upper;
    logic upper_any;
    logic lower_any;
    node = 0;
    base = 0;
    size = Ways;
    for (int level = 0; level < WayBits; level++) begin
      upper_any = 1'b0;
      lower_any = 1'b0;
      for (int way = 0; way < Ways; way++) begin
        if (candidates[way] && way >= base && way < base + size / 2) lower_any = 1'b1;
        if (candidates[way] && way >= base + size / 2 && way < base + size) upper_any = 1'b1;
      end
      upper = bits[node] ? upper_any || !lower_any : !lower_any;
      base  = base + (upper ? size / 2 : 0);
      node  = 2 * node + 1 + int'(upper);
      size  = size / 2;
    end
    return WayBits'(base);
  endfunction

  mask_t invalid;
  mask_t untracked;
  mask_t read_only;
  mask_t written;
  mask_t chosen;

  // Choice order: invalid, no R or W, R only, W
  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      invalid[way] = !blocked_i[way] && !state_i[way].valid;
      untracked[way] = !blocked_i[way] && state_i[way].valid &&
          state_i[way].rd == '0 && state_i[way].wr == '0;
      read_only[way] = !blocked_i[way] && state_i[way].valid &&
          state_i[way].rd != '0 && state_i[way].wr == '0;
      written[way] = !blocked_i[way] && state_i[way].valid && state_i[way].wr != '0;
    end

    if (invalid != '0) begin
      chosen = invalid;
    end else if (untracked != '0) begin
      chosen = untracked;
    end else if (read_only != '0) begin
      chosen = read_only;
    end else begin
      chosen = written;
    end
  end

  assign found_o = chosen != '0;
  assign way_o   = walk(plru_i, chosen);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  always_comb begin
    if (found_o) begin
      a_choice_in_class : assert (chosen[way_o] && !blocked_i[way_o]);
    end
  end
`endif

endmodule
