// =============================================================================
// tb_h3.sv : H3 hash instances at the sizes in use
// =============================================================================

module tb_h3 (
    input  logic [43:0]      key_i,
    output logic [ 3:0][7:0] line_hash_o,
    output logic [ 3:0][9:0] full_hash_o,
    output logic [ 3:0][3:0] small_hash_o
);

  localparam int unsigned Hashes = 4;
  localparam int unsigned LineKeyBits = 38;
  localparam int unsigned SmallKeyBits = 12;

  for (genvar index = 0; index < Hashes; index++) begin : gen_hash

    // Signature size
    stv_h3_hash #(
        .KeyBits (LineKeyBits),
        .HashBits(8),
        .Index   (index)
    ) u_line (
        .key_i (key_i[LineKeyBits-1:0]),
        .hash_o(line_hash_o[index])
    );

    // Whole table
    stv_h3_hash #(
        .KeyBits (44),
        .HashBits(10),
        .Index   (index)
    ) u_full (
        .key_i (key_i),
        .hash_o(full_hash_o[index])
    );

    // Reduced size
    stv_h3_hash #(
        .KeyBits (SmallKeyBits),
        .HashBits(4),
        .Index   (index)
    ) u_small (
        .key_i (key_i[SmallKeyBits-1:0]),
        .hash_o(small_hash_o[index])
    );

  end

endmodule
