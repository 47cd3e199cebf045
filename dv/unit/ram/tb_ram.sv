// =============================================================================
// tb_ram.sv : RAM wrapper, credit and reset sync tests
// =============================================================================

module tb_ram;

  localparam int unsigned Checks = 18;
  localparam int unsigned TimeoutCycles = 200000;

  logic               clk;
  logic  [Checks-1:0] done;
  int                 errors  [Checks];
  int                 total;
  string              variant;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // --------------------------------------------------------------------------
  // One-port RAM shapes
  // --------------------------------------------------------------------------

  tb_ram_1rw_check #(
      .Depth(512),
      .Width(72)
  ) u_1rw_512x72 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_ram_1rw_check #(
      .Depth(32),
      .Width(576)
  ) u_1rw_32x576 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_ram_1rw_check #(
      .Depth(16),
      .Width(72)
  ) u_1rw_16x72 (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  // --------------------------------------------------------------------------
  // One-read one-write RAM shapes
  // --------------------------------------------------------------------------

  tb_ram_1r1w_check #(
      .Depth(128),
      .Width(264)
  ) u_1r1w_128x264 (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  tb_ram_1r1w_check #(
      .Depth(16),
      .Width(576)
  ) u_1r1w_16x576 (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  tb_ram_1r1w_check #(
      .Depth(18),
      .Width(512)
  ) u_1r1w_18x512 (
      .clk_i   (clk),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  tb_ram_1r1w_check #(
      .Depth        (18),
      .Width        (512),
      .TileWriteRegs(1'b1)
  ) u_1r1w_18x512_tile_regs (
      .clk_i   (clk),
      .done_o  (done[17]),
      .errors_o(errors[17])
  );

  tb_ram_1r1w_check #(
      .Depth(32),
      .Width(512)
  ) u_1r1w_32x512 (
      .clk_i   (clk),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  tb_ram_1r1w_check #(
      .Depth(2),
      .Width(66)
  ) u_1r1w_2x66 (
      .clk_i   (clk),
      .done_o  (done[7]),
      .errors_o(errors[7])
  );

  // --------------------------------------------------------------------------
  // Credit counters and reset synchronizer
  // --------------------------------------------------------------------------

  tb_credit_check #(
      .MaxCredits(1)
  ) u_credit_1 (
      .clk_i   (clk),
      .done_o  (done[8]),
      .errors_o(errors[8])
  );

  tb_credit_check #(
      .MaxCredits(4)
  ) u_credit_4 (
      .clk_i   (clk),
      .done_o  (done[9]),
      .errors_o(errors[9])
  );

  tb_credit_check #(
      .MaxCredits(16)
  ) u_credit_16 (
      .clk_i   (clk),
      .done_o  (done[10]),
      .errors_o(errors[10])
  );

  tb_rst_sync_check u_rst_sync (
      .clk_i   (clk),
      .done_o  (done[11]),
      .errors_o(errors[11])
  );

  // --------------------------------------------------------------------------
  // Shapes of the layout configuration
  // --------------------------------------------------------------------------

  tb_ram_1rw_check #(
      .Depth(32),
      .Width(72)
  ) u_1rw_32x72 (
      .clk_i   (clk),
      .done_o  (done[12]),
      .errors_o(errors[12])
  );

  tb_ram_1rw_check #(
      .Depth(4),
      .Width(576)
  ) u_1rw_4x576 (
      .clk_i   (clk),
      .done_o  (done[13]),
      .errors_o(errors[13])
  );

  tb_ram_1r1w_check #(
      .Depth(16),
      .Width(144)
  ) u_1r1w_16x144 (
      .clk_i   (clk),
      .done_o  (done[14]),
      .errors_o(errors[14])
  );

  tb_ram_1r1w_check #(
      .Depth(6),
      .Width(512)
  ) u_1r1w_6x512 (
      .clk_i   (clk),
      .done_o  (done[15]),
      .errors_o(errors[15])
  );

  tb_ram_1r1w_check #(
      .Depth(4),
      .Width(576)
  ) u_1r1w_4x576 (
      .clk_i   (clk),
      .done_o  (done[16]),
      .errors_o(errors[16])
  );

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  initial begin
    fork
      wait (&done);
      repeat (TimeoutCycles) @(posedge clk);
    join_any
    total = 0;
    for (int unsigned index = 0; index < Checks; index++) begin
      total += errors[index];
    end
`ifdef STV_ASAP7
    variant = "ASAP7 macro tiling";
`else
    variant = "behavioural";
`endif
    $display("ram: %0d checks, %s", Checks, variant);
    if (!(&done)) begin
      $display("FAIL unit-ram %s (time-out, done %b)", variant, done);
      $fatal(1);
    end else if (total != 0) begin
      $display("FAIL unit-ram %s (%0d errors)", variant, total);
      $fatal(1);
    end
    $display("PASS unit-ram %s", variant);
    $finish;
  end

endmodule
