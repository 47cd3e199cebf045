// =============================================================================
// tb_ram_1rw_check.sv : random traffic check of one stv_ram_1rw shape
// =============================================================================

module tb_ram_1rw_check #(
    parameter int unsigned Depth  = 512,
    parameter int unsigned Width  = 72,
    parameter int unsigned Cycles = 20000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrBits = $clog2(Depth);

  typedef logic [Width-1:0] word_t;

  logic                 rst_n;
  logic                 req;
  logic                 we;
  logic  [AddrBits-1:0] addr;
  word_t                wdata;
  word_t                rdata;

  stv_ram_1rw #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // Reference
  word_t model   [Depth];
  bit    written [Depth];
  word_t expected;
  bit    expected_known;

  function automatic word_t random_word();
    word_t word;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | word_t'($urandom());
    end
    return word;
  endfunction

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    rst_n = 1'b1;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected = '0;
    expected_known = 1'b0;
    for (int unsigned index = 0; index < Depth; index++) begin
      written[index] = 1'b0;
    end

    // Reset falls after time zero, so that its edge is seen before the first
    // clock edge as it would be in silicon.
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // Check
      if (expected_known && rdata !== expected) begin
        if (errors_o < 10) begin
          $display("ERROR: ram_1rw %0dx%0d cycle %0d read %h want %h", Depth, Width, cycle, rdata,
                   expected);
        end
        errors_o++;
      end

      // Next request, writes first to every row in the first pass
      req = ($urandom() % 4) != 0;
      we = (cycle < Depth) ? 1'b1 : ($urandom() % 3) == 0;
      addr = AddrBits'((cycle < Depth) ? cycle : $urandom() % Depth);
      wdata = random_word();

      // Model
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (req) begin
        expected = model[addr];
        expected_known = written[addr];
      end
    end

    @(negedge clk_i);
    req = 1'b0;
    done_o = 1'b1;
  end

endmodule
