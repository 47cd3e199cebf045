// =============================================================================
// tb_mshr_base.svh : Clock and error count of the miss testbenches
// =============================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int cycle;
  int errors;

  // Only the first 20 errors are printed
  function automatic void fail(string message);
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
    errors++;
  endfunction
