// =============================================================================
// fakeram_512x8.sv : simulation model of the ASAP7 fakeram_512x8 macro
// =============================================================================

// The read port drives random data after a write or an idle cycle, so the
// wrapper cannot lean on the macro to hold its last read word.
module fakeram_512x8 (
    input  logic       clk,
    input  logic       ce_in,
    input  logic       we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);

  localparam int unsigned Depth = 512;
  localparam int unsigned Width = 8;

  logic [Width-1:0] memory[Depth];

  function automatic logic [Width-1:0] noise();
    return Width'({$urandom(), $urandom()});
  endfunction

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
      rd_out          <= noise();
    end else if (ce_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= noise();
    end
  end

endmodule
