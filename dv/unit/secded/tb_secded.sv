// =============================================================================
// tb_secded.sv : encoder and decoder pair for the SECDED test
// =============================================================================

module tb_secded (
    input  logic [63:0] data_i,
    input  logic        poison_i,
    output logic [71:0] code_o,
    input  logic [71:0] code_i,
    output logic [63:0] data_o,
    output logic        syndrome_nonzero_o,
    output logic        corrected_o,
    output logic        uncorrectable_o,
    output logic        poison_o
);

  stv_secded_enc u_enc (
      .data_i  (data_i),
      .poison_i(poison_i),
      .code_o  (code_o)
  );

  stv_secded_dec u_dec (
      .code_i            (code_i),
      .data_o            (data_o),
      .syndrome_nonzero_o(syndrome_nonzero_o),
      .corrected_o       (corrected_o),
      .uncorrectable_o   (uncorrectable_o),
      .poison_o          (poison_o)
  );

endmodule
