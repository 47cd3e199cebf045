// =============================================================================
// stv_h3_hash.sv : H3 hash of a key, one table row per bit
// =============================================================================

module stv_h3_hash
  import stv_h3_table_pkg::*;
#(
    parameter int unsigned KeyBits  = 38,
    parameter int unsigned HashBits = 8,
    parameter int unsigned Index    = 0
) (
    input  logic [ KeyBits-1:0] key_i,
    output logic [HashBits-1:0] hash_o
);

  // Table limits
  if (KeyBits > H3KeyBits || KeyBits == 0) begin : gen_key_bits_error
    $error("stv_h3_hash: KeyBits %0d outside 1 to %0d", KeyBits, H3KeyBits);
  end
  if (HashBits > H3HashBits || HashBits == 0) begin : gen_hash_bits_error
    $error("stv_h3_hash: HashBits %0d outside 1 to %0d", HashBits, H3HashBits);
  end
  if (Index >= H3Hashes) begin : gen_index_error
    $error("stv_h3_hash: Index %0d outside 0 to %0d", Index, H3Hashes - 1);
  end

  // Row XOR
  always_comb begin
    hash_o = '0;
    for (int unsigned bit_index = 0; bit_index < KeyBits; bit_index++) begin
      if (key_i[bit_index]) begin
        hash_o = hash_o ^ H3Table[Index][bit_index][HashBits-1:0];
      end
    end
  end

endmodule
