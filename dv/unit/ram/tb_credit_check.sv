// =============================================================================
// tb_credit_check.sv : random credit traffic and reset check
// =============================================================================

module tb_credit_check #(
    parameter int unsigned MaxCredits = 4,
    parameter int unsigned Cycles     = 20000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned CountBits = $clog2(MaxCredits + 1);

  logic                 rst_n;
  logic                 credit_return;
  logic                 credit_take;
  logic                 credit_available;
  logic [CountBits-1:0] count;

  stv_credit_counter #(
      .MaxCredits(MaxCredits)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .credit_return_i   (credit_return),
      .credit_take_i     (credit_take),
      .credit_available_o(credit_available),
      .count_o           (count)
  );

  // Reference
  int unsigned model;
  int unsigned full_seen;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    rst_n = 1'b0;
    credit_return = 1'b0;
    credit_take = 1'b0;
    model = 0;
    full_seen = 0;

    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // Check
      if (count != CountBits'(model) || credit_available != (model != 0)) begin
        if (errors_o < 10) begin
          $display("ERROR: credits max %0d cycle %0d count %0d want %0d", MaxCredits, cycle, count,
                   model);
        end
        errors_o++;
      end
      if (model == MaxCredits) full_seen++;

      // Reset in mid-traffic
      if (rst_n && ($urandom() % 1000) == 0) begin
        rst_n = 1'b0;
        model = 0;
      end else if (!rst_n) begin
        rst_n = 1'b1;
      end

      // Legal take and return
      credit_take   = (model != 0) && rst_n && ($urandom() % 2) == 0;
      credit_return = ((model < MaxCredits) || credit_take) && ($urandom() % 2) == 0;

      // Model
      if (rst_n) begin
        model = model + (credit_return ? 1 : 0) - (credit_take ? 1 : 0);
      end
    end

    if (full_seen == 0) begin
      $display("ERROR: credits max %0d never full", MaxCredits);
      errors_o++;
    end
    @(negedge clk_i);
    credit_take = 1'b0;
    credit_return = 1'b0;
    done_o = 1'b1;
  end

endmodule
