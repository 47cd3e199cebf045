// =============================================================================
// tb_fifo_check.sv : random traffic, flush and reset check of stv_fifo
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

  // Reference
  entry_t      model     [$];
  int unsigned push_rate;
  int unsigned pop_rate;
  int unsigned full_seen;
  int unsigned resets;

  task automatic fail(string what, int unsigned cycle);
    if (errors_o < 10) begin
      $display("ERROR: fifo depth %0d cycle %0d %s", Depth, cycle, what);
    end
    errors_o++;
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    push_rate = 50;
    pop_rate = 50;
    full_seen = 0;
    resets = 0;

    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // Check
      if (count != CountBits'(model.size())) fail("count", cycle);
      if (push_ready != (model.size() < Depth)) fail("push_ready", cycle);
      if (pop_valid != (model.size() != 0)) fail("pop_valid", cycle);
      if (pop_valid && model.size() != 0 && pop_data != model[0]) fail("pop_data", cycle);
      if (model.size() == Depth) full_seen++;

      // Rates change in phases to reach full and empty
      if (cycle % 256 == 0) begin
        push_rate = $urandom() % 101;
        pop_rate  = $urandom() % 101;
      end

      // Reset in mid-traffic, held for one or two cycles
      if (rst_n && ($urandom() % 1500) == 0) begin
        rst_n = 1'b0;
        resets++;
        model.delete();
      end else if (!rst_n) begin
        rst_n = ($urandom() % 2) == 0;
      end

      // Next inputs
      push_valid = ($urandom() % 100) < push_rate;
      pop_ready = ($urandom() % 100) < pop_rate;
      flush = ($urandom() % 200) == 0;
      push_data = entry_t'($urandom());

      // Model
      if (rst_n) begin
        if (flush) begin
          model.delete();
        end else begin
          if (pop_valid && pop_ready) begin
            void'(model.pop_front());
          end
          if (push_valid && push_ready) begin
            model.push_back(push_data);
          end
        end
      end
    end

    if (full_seen == 0 || resets == 0) begin
      $display("ERROR: fifo depth %0d never full or never reset", Depth);
      errors_o++;
    end
    @(negedge clk_i);
    push_valid = 1'b0;
    done_o = 1'b1;
  end

endmodule
