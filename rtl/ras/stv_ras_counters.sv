// =============================================================================
// stv_ras_counters.sv : Saturating event counters
// =============================================================================

module stv_ras_counters #(
    parameter int unsigned Counters  = 35,
    parameter int unsigned StepBits  = 3,
    parameter int unsigned IndexBits = $clog2(Counters)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic [ Counters-1:0][StepBits-1:0] step_i,
    input  logic [IndexBits-1:0]               read_index_i,
    output logic [         31:0]               read_data_o
);

  localparam int unsigned CountBits = 32;
  localparam logic [CountBits-1:0] CountMax = '1;

  logic [Counters-1:0][ StepBits-1:0] step_q;
  logic [Counters-1:0][CountBits-1:0] count_q;
  logic [Counters-1:0][CountBits-1:0] count_next;

  // Steps are added one cycle after their events. A clear drops the step in
  // flight as well as the events of its own cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (clear_i) begin
      step_q <= '0;
    end else begin
      step_q <= step_i;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < Counters; index++) begin
      logic [CountBits:0] sum;

      sum = {1'b0, count_q[index]} + (CountBits + 1)'(step_q[index]);
      count_next[index] = sum[CountBits] ? CountMax : sum[CountBits-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_next;
    end
  end

  assign read_data_o = (int'(read_index_i) < Counters) ? count_q[read_index_i] : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  for (genvar index = 0; index < Counters; index++) begin : gen_assert
    a_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !clear_i && count_q[index] == CountMax |=> count_q[index] == CountMax);

    a_never_wraps :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> count_q[index] >= $past(
        count_q[index]
    ));

    a_step_added :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !clear_i && count_q[index] <= CountMax - CountBits'(step_q[index]) |=>
        count_q[index] == $past(
        count_q[index] + CountBits'(step_q[index])
    ));
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
