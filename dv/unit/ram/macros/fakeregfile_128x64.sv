// =============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 fakeregfile_128x64 macro
// =============================================================================

// Read before write on one address. An idle read port drives random data.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Depth = 128;
  localparam int unsigned Width = 64;

  logic [Width-1:0] memory[Depth];

  function automatic logic [Width-1:0] noise();
    return Width'({$urandom(), $urandom()});
  endfunction

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= noise();
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
