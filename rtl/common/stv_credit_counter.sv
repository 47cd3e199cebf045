// =============================================================================
// stv_credit_counter.sv : credit counter, empty out of reset
// =============================================================================

module stv_credit_counter #(
    parameter int unsigned MaxCredits = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            credit_return_i,
    input  logic                            credit_take_i,
    output logic                            credit_available_o,
    output logic [$clog2(MaxCredits+1)-1:0] count_o
);

  localparam int unsigned CountBits = $clog2(MaxCredits + 1);

  typedef logic [CountBits-1:0] count_t;

  if (MaxCredits == 0) begin : gen_max_credits_error
    $error("stv_credit_counter: MaxCredits must be at least 1");
  end

  count_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (credit_return_i && !credit_take_i) begin
      count_q <= count_q + 1'b1;
    end else if (credit_take_i && !credit_return_i) begin
      count_q <= count_q - 1'b1;
    end
  end

  assign credit_available_o = count_q != '0;
  assign count_o = count_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_take_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_take_i |-> credit_available_o);

  a_return_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_return_i && !credit_take_i |-> count_q < count_t'(MaxCredits));

  // The bound is only checkable when the counter can exceed it
  if ((2 ** CountBits) - 1 > MaxCredits) begin : gen_count_bound
    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(MaxCredits));
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
