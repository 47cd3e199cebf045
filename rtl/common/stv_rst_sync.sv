// =============================================================================
// stv_rst_sync.sv : reset synchronizer with synchronous release
// =============================================================================

module stv_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  // A library synchronizer cell replaces this chain in a production flow. The
  // output clears flops asynchronously and is also sampled by assertions.
  // verilator lint_off SYNCASYNCNET
  logic [Stages-1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_async_assert :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);

  a_release_delay :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, Stages));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
