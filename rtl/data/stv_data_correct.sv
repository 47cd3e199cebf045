// =============================================================================
// stv_data_correct.sv : SECDED correction from a registered syndrome
// =============================================================================

module stv_data_correct
  import stv_secded_pkg::*;
(
    input  syndrome_t                syndrome_i,
    input  logic      [DataBits-1:0] data_i,
    output logic      [DataBits-1:0] data_o,
    output logic                     corrected_o,
    output logic                     uncorrectable_o,
    output logic                     poison_o
);

  logic [ DataBits-1:0] flip;
  logic [CheckBits-1:0] check_flip;

  // Column match
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataBits; bit_index++) begin
      flip[bit_index] = syndrome_i == DataColumn[bit_index];
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < CheckBits; row++) begin
      check_flip[row] = syndrome_i == syndrome_t'(1 << row);
    end
  end

  // Outputs
  assign data_o = data_i ^ flip;
  assign corrected_o = (|flip) || (|check_flip);
  assign poison_o = syndrome_i == PoisonSyndrome;
  assign uncorrectable_o = (|syndrome_i) && !corrected_o && !poison_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  always_comb begin
    assert final ($onehot0({corrected_o, uncorrectable_o, poison_o}));
    assert final ($onehot0(flip));
  end
`endif

endmodule
