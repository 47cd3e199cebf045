// =============================================================================
// stv_fifo.sv : flop FIFO with registered pop data
// =============================================================================

module stv_fifo #(
    parameter int unsigned Depth = 4,
    parameter type data_t = logic
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        push_valid_i,
    output logic                        push_ready_o,
    input  data_t                       push_data_i,
    output logic                        pop_valid_o,
    input  logic                        pop_ready_i,
    output data_t                       pop_data_o,
    output logic  [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam logic [PtrBits-1:0] LastSlot = PtrBits'(Depth - 1);

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [CountBits-1:0] count_t;

  if (Depth == 0) begin : gen_depth_error
    $error("stv_fifo: Depth must be at least 1");
  end

  data_t storage[Depth];
  ptr_t write_ptr_q;
  ptr_t read_ptr_q;
  count_t count_q;
  logic ready_q;
  logic push;
  logic pop;
  logic full;
  logic empty;

  // The ready comes from a reset flop rather than from rst_ni, so it stays
  // low in reset and in the first cycle after it without a path from the
  // reset pin.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Handshakes
  assign full = count_q == count_t'(Depth);
  assign empty = count_q == '0;
  assign push_ready_o = ready_q && !full;
  assign pop_valid_o = !empty;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      storage[write_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = storage[read_ptr_q];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_push_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !push_ready_o && !pop_valid_o);

  a_push_ready_low_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full |-> !push_ready_o);

  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < count_t'(Depth));

  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q > '0);

  // The bound is only checkable when the counter can exceed it
  if ((2 ** CountBits) - 1 > Depth) begin : gen_count_bound
    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth));
  end

  a_pop_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_o && !pop_ready_i && !flush_i |=> pop_valid_o && $stable(
      pop_data_o
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
