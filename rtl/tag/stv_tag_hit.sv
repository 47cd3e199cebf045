// =============================================================================
// stv_tag_hit.sv : Lookup hit, way and state select
// =============================================================================

module stv_tag_hit
  import stv_pkg::*;
#(
    parameter int unsigned Ways = 8
) (
    // From the tag copy, a cycle after the read
    input logic [Ways-1:0] equal_i,
    input logic [Ways-1:0] parity_bad_i,
    input logic            stolen_i,

    // From the state words, late in the cycle
    input line_state_t [Ways-1:0] state_i,

    output logic        [        Ways-1:0] bad_o,
    output logic        [        Ways-1:0] match_o,
    output logic                           hit_o,
    output logic        [$clog2(Ways)-1:0] way_o,
    output line_state_t                    state_o,
    output logic                           tag_error_o
);

  localparam int unsigned WayBits = $clog2(Ways);

  // The tag compare and its parity are formed before this module, so the
  // valid bits of the state words only gate finished per-way terms. The
  // boundary keeps the area mapping from folding valid into the compare tree.
  logic [Ways-1:0] candidate;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      candidate[way] = equal_i[way] && !parity_bad_i[way];
      bad_o[way]     = state_i[way].valid && parity_bad_i[way];
      match_o[way]   = state_i[way].valid && candidate[way];
    end
  end

  // At most one valid way matches unless the read was stolen, as
  // a_hit_one_way checks in stv_tag, so the way and the state are formed by OR
  // instead of a priority chain. A stolen lookup has no hit and no state.
  always_comb begin
    way_o   = '0;
    state_o = '0;
    for (int way = 0; way < Ways; way++) begin
      if (match_o[way]) begin
        way_o = way_o | WayBits'(way);
      end
      state_o = state_o | (state_i[way] & {$bits(line_state_t) {match_o[way] && !stolen_i}});
    end
  end

  assign hit_o       = match_o != '0 && !stolen_i;
  assign tag_error_o = bad_o != '0 || stolen_i;

endmodule
