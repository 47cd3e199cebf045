// =============================================================================
// tb_rst_sync_check.sv : assert and release check of stv_rst_sync
// =============================================================================

module tb_rst_sync_check #(
    parameter int unsigned Pulses = 200
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned ReleaseCycles = 2;

  logic rst_n;
  logic rst_sync_n;

  stv_rst_sync u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  task automatic fail(string what);
    if (errors_o < 10) begin
      $display("ERROR: rst_sync %s at %0t", what, $time);
    end
    errors_o++;
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    rst_n = 1'b1;

    // Reset falls after time zero, so that its edge is seen before the first
    // clock edge as it would be in silicon.
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk_i);

    for (int unsigned pulse = 0; pulse < Pulses; pulse++) begin

      // Release, then count edges until the output follows
      rst_n = 1'b1;
      for (int unsigned edges = 1; edges <= ReleaseCycles + 1; edges++) begin
        @(negedge clk_i);
        if (rst_sync_n != (edges >= ReleaseCycles)) fail("release timing");
      end
      repeat ($urandom() % 5) begin
        @(negedge clk_i);
        if (!rst_sync_n) fail("dropped while released");
      end

      // Assert away from a clock edge, seen without a clock
      #1;
      rst_n = 1'b0;
      #1;
      if (rst_sync_n) fail("assert not asynchronous");
      repeat (1 + $urandom() % 3) begin
        @(negedge clk_i);
        if (rst_sync_n) fail("released while asserted");
      end
    end

    done_o = 1'b1;
  end

endmodule
