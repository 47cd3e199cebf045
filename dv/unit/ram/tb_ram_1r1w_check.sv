// =============================================================================
// tb_ram_1r1w_check.sv : random traffic check of one stv_ram_1r1w shape
// =============================================================================

module tb_ram_1r1w_check #(
    parameter int unsigned Depth         = 128,
    parameter int unsigned Width         = 264,
    parameter int unsigned Cycles        = 20000,
    parameter bit          TileWriteRegs = 1'b0
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrBits = $clog2(Depth);

  typedef logic [Width-1:0] word_t;

  logic                 rst_n;
  logic                 rd_en;
  logic  [AddrBits-1:0] rd_addr;
  word_t                rd_data;
  logic                 wr_en;
  logic  [AddrBits-1:0] wr_addr;
  word_t                wr_data;
  word_t                wr_mask;

  // With tile registers the enable and address are presented a cycle early
  logic                 next_wr_en;
  logic  [AddrBits-1:0] next_wr_addr;

  stv_ram_1r1w #(
      .Depth        (Depth),
      .Width        (Width),
      .TileWriteRegs(TileWriteRegs)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (TileWriteRegs ? next_wr_en : wr_en),
      .wr_addr_i(TileWriteRegs ? next_wr_addr : wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask)
  );

  // Reference, with a mask of the bits written so far
  word_t model          [Depth];
  word_t known          [Depth];
  word_t expected;
  word_t expected_known;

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
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    next_wr_en = 1'b0;
    next_wr_addr = '0;
    wr_data = '0;
    wr_mask = '0;
    expected = '0;
    expected_known = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      known[index] = '0;
    end

    // Reset falls after time zero, so that its edge is seen before the first
    // clock edge as it would be in silicon.
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // Check
      if (((rd_data ^ expected) & expected_known) != '0) begin
        if (errors_o < 10) begin
          $display("ERROR: ram_1r1w %0dx%0d cycle %0d read %h want %h", Depth, Width, cycle,
                   rd_data, expected);
        end
        errors_o++;
      end

      // Next access, full writes to every row in the first pass
      rd_en        = ($urandom() % 3) != 0;
      rd_addr      = AddrBits'($urandom() % Depth);
      wr_en        = next_wr_en;
      wr_addr      = next_wr_addr;
      next_wr_en   = (cycle < Depth) ? 1'b1 : ($urandom() % 2) == 0;
      next_wr_addr = AddrBits'((cycle < Depth) ? cycle : $urandom() % Depth);
      if (!TileWriteRegs) begin
        wr_en   = next_wr_en;
        wr_addr = next_wr_addr;
      end
      if (($urandom() % 4) == 0) begin
        if (TileWriteRegs) begin
          rd_addr = wr_addr;
        end else begin
          wr_addr = rd_addr;
        end
      end
      wr_data = random_word();
      case ($urandom() % 3)
        0: wr_mask = '1;
        1: wr_mask = random_word();
        default: wr_mask = random_word() & random_word();
      endcase
      if (cycle <= Depth) begin
        wr_mask = '1;
      end

      // Model, read before write
      if (rd_en) begin
        expected = model[rd_addr];
        expected_known = known[rd_addr];
      end
      if (wr_en) begin
        model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        known[wr_addr] = known[wr_addr] | wr_mask;
      end
    end

    @(negedge clk_i);
    rd_en      = 1'b0;
    wr_en      = 1'b0;
    next_wr_en = 1'b0;
    done_o     = 1'b1;
  end

endmodule
