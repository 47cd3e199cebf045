// =============================================================================
// stv_secded_dec.sv : SECDED (72,64) decoder with poison detection
// =============================================================================

module stv_secded_dec
  import stv_secded_pkg::*;
(
    input  logic [71:0] code_i,
    output logic [63:0] data_o,
    output logic        syndrome_nonzero_o,
    output logic        corrected_o,
    output logic        uncorrectable_o,
    output logic        poison_o
);

  logic      [ DataBits-1:0] data;
  syndrome_t                 check;
  syndrome_t                 syndrome;
  logic      [ DataBits-1:0] data_flip;
  logic      [CheckBits-1:0] check_flip;
  logic                      data_hit;
  logic                      check_hit;

  assign data = code_i[DataBits-1:0];
  assign check = code_i[CodeBits-1:DataBits];

  // Syndrome
  assign syndrome = check_bits(data) ^ check;
  assign syndrome_nonzero_o = |syndrome;

  // Column match
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataBits; bit_index++) begin
      data_flip[bit_index] = syndrome == DataColumn[bit_index];
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < CheckBits; row++) begin
      check_flip[row] = syndrome == syndrome_t'(1 << row);
    end
  end

  assign data_hit = |data_flip;
  assign check_hit = |check_flip;

  // Outputs
  assign data_o = data ^ data_flip;
  assign corrected_o = data_hit || check_hit;
  assign poison_o = syndrome == PoisonSyndrome;
  assign uncorrectable_o = syndrome_nonzero_o && !corrected_o && !poison_o;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  always_comb begin
    assert final ($onehot0({corrected_o, uncorrectable_o, poison_o}));
    assert final (syndrome_nonzero_o || !(corrected_o || uncorrectable_o || poison_o));
    assert final ($onehot0(data_flip));
  end
`endif

endmodule
