// =============================================================================
// tb_fifo.sv : stv_fifo at several depths
// =============================================================================

module tb_fifo;

  localparam int unsigned Checks = 5;
  localparam int unsigned TimeoutCycles = 100000;

  localparam int unsigned Depths[Checks] = '{1, 2, 3, 4, 16};

  logic              clk;
  logic [Checks-1:0] done;
  int                errors[Checks];
  int                total;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  for (genvar c = 0; c < Checks; c++) begin : gen_check
    tb_fifo_check #(
        .Depth(Depths[c])
    ) u_check (
        .clk_i   (clk),
        .done_o  (done[c]),
        .errors_o(errors[c])
    );
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  initial begin
    fork
      wait (&done);
      repeat (TimeoutCycles) @(posedge clk);
    join_any
    total = 0;
    for (int unsigned index = 0; index < Checks; index++) begin
      total += errors[index];
    end
    if (!(&done)) begin
      $display("FAIL unit-fifo (time-out, done %b)", done);
      $fatal(1);
    end else if (total != 0) begin
      $display("FAIL unit-fifo (%0d errors)", total);
      $fatal(1);
    end
    $display("PASS unit-fifo");
    $finish;
  end

endmodule
