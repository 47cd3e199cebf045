// =============================================================================
// tb_fifo_check.sv : stv_fifo against a queue model
// =============================================================================

module tb_fifo_check #(
    parameter int unsigned Depth  = 4,
    parameter int unsigned Cycles = 20000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned CountBits = $clog2(Depth + 1);

  typedef struct packed {
    logic [7:0]  tag;
    logic [15:0] value;
  } entry_t;

  logic                   rst_n;
  logic                   flush;
  logic                   push_valid;
  logic                   push_ready;
  entry_t                 push_data;
  logic                   pop_valid;
  logic                   pop_ready;
  entry_t                 pop_data;
  logic   [CountBits-1:0] count;

  stv_fifo #(
      .Depth (Depth),
      .data_t(entry_t)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // ===========================================================================
  // Model
  // ===========================================================================

  entry_t      model           [$];
  logic        out_of_reset;
  logic        ready_expected;
  int unsigned push_rate;
  int unsigned pop_rate;
  int unsigned full_seen;
  int unsigned full_pop_seen;
  int unsigned flush_push_seen;
  int unsigned reset_push_seen;
  int unsigned resets;

  task automatic fail(string what, int unsigned cycle);
    if (errors_o < 10) begin
      $display("ERROR: fifo depth %0d cycle %0d %s", Depth, cycle, what);
    end
    errors_o++;
  endtask

  // Outputs of the cycle, sampled after the inputs have settled
  task automatic check(int unsigned cycle);
    if (!rst_n) begin
      model.delete();
    end
    ready_expected = rst_n && out_of_reset && model.size() < Depth;
    if (push_ready !== ready_expected) begin
      fail($sformatf("push_ready %b, expected %b", push_ready, ready_expected), cycle);
    end
    if (pop_valid !== (model.size() != 0)) fail("pop_valid", cycle);
    if (count !== CountBits'(model.size())) fail("count", cycle);
    if (pop_valid && model.size() != 0 && pop_data !== model[0]) fail("pop_data", cycle);
  endtask

  // State after the next rising edge
  task automatic step();
    if (model.size() == Depth) begin
      full_seen++;
      if (pop_ready) full_pop_seen++;
    end
    if (!rst_n) begin
      if (push_valid) reset_push_seen++;
      model.delete();
    end else if (flush) begin
      if (push_valid) flush_push_seen++;
      model.delete();
    end else begin
      if (model.size() != 0 && pop_ready) begin
        void'(model.pop_front());
      end
      if (push_valid && ready_expected) begin
        model.push_back(push_data);
      end
    end
    out_of_reset = rst_n;
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    rst_n = 1'b1;
    flush = 1'b0;
    push_valid = 1'b1;
    push_data = '0;
    pop_ready = 1'b1;
    out_of_reset = 1'b0;
    push_rate = 50;
    pop_rate = 50;
    full_seen = 0;
    full_pop_seen = 0;
    flush_push_seen = 0;
    reset_push_seen = 0;
    resets = 1;

    // Reset falls before the first clock edge, as at power-on
    #1 rst_n = 1'b0;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // Reset at the start and in mid-traffic, held for one to four cycles
      if (cycle < 3) begin
        rst_n = 1'b0;
      end else if (rst_n && ($urandom() % 1500) == 0) begin
        rst_n = 1'b0;
        resets++;
      end else if (!rst_n) begin
        rst_n = ($urandom() % 3) != 0;
      end

      // Rates change in phases to reach full and empty
      if (cycle % 256 == 0) begin
        push_rate = $urandom() % 101;
        pop_rate  = $urandom() % 101;
      end

      push_valid = ($urandom() % 100) < push_rate;
      pop_ready = ($urandom() % 100) < pop_rate;
      flush = ($urandom() % 200) == 0;
      push_data = entry_t'($urandom());

      // A push is offered in every reset cycle and in the first one after
      if (!rst_n || !out_of_reset) begin
        push_valid = 1'b1;
      end

      #1;
      check(cycle);
      step();
    end

    if (full_seen == 0 || full_pop_seen == 0 || flush_push_seen == 0 || reset_push_seen == 0
        || resets < 2) begin
      $display("ERROR: fifo depth %0d full %0d, full with pop %0d, flush with push %0d", Depth,
               full_seen, full_pop_seen, flush_push_seen);
      $display("ERROR: fifo depth %0d push in reset %0d, resets %0d", Depth, reset_push_seen,
               resets);
      errors_o++;
    end
    @(negedge clk_i);
    push_valid = 1'b0;
    done_o = 1'b1;
  end

endmodule
