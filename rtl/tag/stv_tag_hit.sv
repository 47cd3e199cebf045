// =============================================================================
// stv_tag_hit.sv : Lookup hit, way and state select
// =============================================================================

module stv_tag_hit
  import stv_pkg::*;
#(
    parameter int unsigned Ways = 8
) (
    // From the tag copy, a cycle after the read
    input logic [Ways-1:0] tag_match_i,
    input logic [Ways-1:0] parity_bad_i,
    input logic            stolen_i,

    // The same results by source: the macro word, or a held or forwarded word
    input logic [Ways-1:0] raw_i,
    input logic [Ways-1:0] raw_match_i,
    input logic [Ways-1:0] raw_bad_i,
    input logic [Ways-1:0] kept_match_i,
    input logic [Ways-1:0] kept_bad_i,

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

  // A tag match already excludes an entry that fails parity. These terms
  // serve the PLRU touch, the repair and the checks.
  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      bad_o[way]   = state_i[way].valid && parity_bad_i[way];
      match_o[way] = state_i[way].valid && tag_match_i[way];
    end
  end

  // At most one valid way matches unless the read was stolen, as
  // a_hit_one_way checks in stv_tag, so the way and the state are formed by OR
  // instead of a priority chain. A stolen lookup has no hit and no state. The
  // results of the macro word arrive last, so each meets only gates of flop
  // and state-word terms and the final OR.
  logic [Ways-1:0] take_raw;
  logic [Ways-1:0] take_kept;
  logic [Ways-1:0] valid_raw;
  logic            early_error;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      take_raw[way]  = state_i[way].valid && raw_i[way] && !stolen_i;
      take_kept[way] = state_i[way].valid && !raw_i[way] && kept_match_i[way] && !stolen_i;
      valid_raw[way] = state_i[way].valid && raw_i[way];
    end
  end

  always_comb begin
    hit_o   = 1'b0;
    way_o   = '0;
    state_o = '0;
    for (int way = 0; way < Ways; way++) begin
      hit_o = hit_o || (take_raw[way] && raw_match_i[way]) || take_kept[way];
      for (int bit_index = 0; bit_index < WayBits; bit_index++) begin
        if (way[bit_index]) begin
          way_o[bit_index] = way_o[bit_index] || (valid_raw[way] && raw_match_i[way]) ||
              (state_i[way].valid && !raw_i[way] && kept_match_i[way]);
        end
      end
      state_o = state_o | (state_i[way] & {$bits(line_state_t) {take_raw[way] && raw_match_i[way]}})
          | (state_i[way] & {$bits(line_state_t) {take_kept[way]}});
    end
  end

  always_comb begin
    early_error = stolen_i;
    for (int way = 0; way < Ways; way++) begin
      early_error = early_error || (state_i[way].valid && !raw_i[way] && kept_bad_i[way]);
    end
  end

  assign tag_error_o = early_error || (valid_raw & raw_bad_i) != '0;

endmodule
