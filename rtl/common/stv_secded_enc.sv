// =============================================================================
// stv_secded_enc.sv : SECDED (72,64) encoder with poison form
// =============================================================================

module stv_secded_enc
  import stv_secded_pkg::*;
(
    input  logic [63:0] data_i,
    input  logic        poison_i,
    output logic [71:0] code_o
);

  syndrome_t check;
  syndrome_t poison_mask;

  assign check = check_bits(data_i);
  assign poison_mask = poison_i ? PoisonSyndrome : '0;
  assign code_o[DataBits-1:0] = data_i;
  assign code_o[CodeBits-1:DataBits] = check ^ poison_mask;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  always_comb begin
    assert final ((code_o[CodeBits-1:DataBits] ^ check_bits(code_o[DataBits-1:0])) == poison_mask);
  end
`endif

endmodule
