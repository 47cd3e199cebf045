// =============================================================================
// stv_secded_pkg.sv : Hsiao (72,64) SECDED code constants
// =============================================================================

package stv_secded_pkg;

  localparam int unsigned DataBits = 64;
  localparam int unsigned CheckBits = 8;
  localparam int unsigned CodeBits = DataBits + CheckBits;

  typedef logic [CheckBits-1:0] syndrome_t;

  // --------------------------------------------------------------------------
  // H-matrix data columns
  // --------------------------------------------------------------------------

  // Bits 0 to 55 take the 56 weight-3 bytes in ascending order. Bits 56 to 63
  // take 8'h1F rotated left by 0 to 7, which leaves every row with 27 ones.
  // verilog_format: off
  localparam logic [DataBits-1:0][CheckBits-1:0] DataColumn = {
    8'h8F, 8'hC7, 8'hE3, 8'hF1, 8'hF8, 8'h7C, 8'h3E, 8'h1F,  // 63..56
    8'hE0, 8'hD0, 8'hC8, 8'hC4, 8'hC2, 8'hC1, 8'hB0, 8'hA8,  // 55..48
    8'hA4, 8'hA2, 8'hA1, 8'h98, 8'h94, 8'h92, 8'h91, 8'h8C,  // 47..40
    8'h8A, 8'h89, 8'h86, 8'h85, 8'h83, 8'h70, 8'h68, 8'h64,  // 39..32
    8'h62, 8'h61, 8'h58, 8'h54, 8'h52, 8'h51, 8'h4C, 8'h4A,  // 31..24
    8'h49, 8'h46, 8'h45, 8'h43, 8'h38, 8'h34, 8'h32, 8'h31,  // 23..16
    8'h2C, 8'h2A, 8'h29, 8'h26, 8'h25, 8'h23, 8'h1C, 8'h1A,  // 15.. 8
    8'h19, 8'h16, 8'h15, 8'h13, 8'h0E, 8'h0D, 8'h0B, 8'h07   //  7.. 0
  };
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Poison
  // --------------------------------------------------------------------------

  // All-ones is the only even syndrome that exactly 8 double-bit errors reach,
  // the least any 72-column code allows. Each of them pairs a weight-5 column
  // with its weight-3 complement.
  localparam syndrome_t PoisonSyndrome = 8'hFF;

  // --------------------------------------------------------------------------
  // Check bits
  // --------------------------------------------------------------------------

  function automatic logic [CheckBits-1:0][DataBits-1:0] row_masks();
    logic [CheckBits-1:0][DataBits-1:0] masks;
    for (int row = 0; row < CheckBits; row++) begin
      for (int bit_index = 0; bit_index < DataBits; bit_index++) begin
        masks[row][bit_index] = DataColumn[bit_index][row];
      end
    end
    return masks;
  endfunction

  localparam logic [CheckBits-1:0][DataBits-1:0] RowMask = row_masks();

  // One reduction XOR per check bit, so synthesis builds balanced trees
  function automatic syndrome_t check_bits(logic [DataBits-1:0] data);
    syndrome_t check;
    for (int row = 0; row < CheckBits; row++) begin
      check[row] = ^(data & RowMask[row]);
    end
    return check;
  endfunction

endpackage
