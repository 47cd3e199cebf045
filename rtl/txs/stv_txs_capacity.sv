// =============================================================================
// stv_txs_capacity.sv : Distinct-line count of constrained transactions
// =============================================================================

module stv_txs_capacity
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic          [UpdatePorts-1:0]              update_valid_i,
    input  line_update_t  [UpdatePorts-1:0]              update_i,
    input  logic          [UpdatePorts-1:0][Threads-1:0] old_rd_i,
    input  logic          [UpdatePorts-1:0][Threads-1:0] old_wr_i,
    input  flash_t                                       flash_i,
    input  thread_state_t [    Threads-1:0]              thread_state_i,
    output logic          [    Threads-1:0]              capacity_o
);

  localparam int unsigned Limit = Cfg.ConstrainedLines;
  localparam int unsigned CountBits = $clog2(Limit + 2);
  localparam logic [CountBits-1:0] CountFull = CountBits'(Limit + 1);
  localparam int unsigned StepBits = $clog2(UpdatePorts + 1);

  typedef logic [CountBits-1:0] count_t;
  typedef logic [StepBits-1:0] step_t;

  // The lines of a cycle are registered as a step and added at the next
  // edge, so the late update fields meet only a compare with the room left.
  count_t [Threads-1:0] count_q;
  count_t [Threads-1:0] count_d;
  step_t  [Threads-1:0] step_q;
  step_t  [Threads-1:0] step_d;

  // A port counts a new line for a thread when it sets the thread's first bit
  // on it. An install brings a new line, so its old bits do not matter. W is
  // set at install only by a victim-buffer swap-back, whose line was counted
  // when its W bit was first set, so only R counts on an install.
  function automatic logic first_bit(line_update_e kind, logic rd, logic wr, logic old_rd,
                                     logic old_wr);
    logic sets;
    unique case (kind)
      UPD_SET_READ:  sets = rd;
      UPD_SET_WRITE: sets = wr;
      UPD_INSTALL:   sets = rd;
      default:       sets = 1'b0;
    endcase
    return sets && (kind == UPD_INSTALL || !(old_rd || old_wr));
  endfunction

  logic       same_line;
  logic [1:0] store_line;

  assign same_line = update_i[UpdateLd0].set == update_i[UpdateLd1].set &&
      update_i[UpdateLd0].way == update_i[UpdateLd1].way;

  for (genvar port = UpdateLd0; port <= UpdateLd1; port++) begin : gen_store_line
    assign store_line[port] = update_i[port].set == update_i[UpdateSt].set &&
        update_i[port].way == update_i[UpdateSt].way;
  end

  for (genvar thread = 0; thread < Threads; thread++) begin : gen_thread
    logic        [UpdatePorts-1:0] new_line;
    logic                          tracking;
    logic                          shared;
    logic                          store_shared;
    logic                          full;
    int unsigned                   total;
    int unsigned                   room;
    int unsigned                   step;

    always_comb begin
      for (int port = 0; port < UpdatePorts; port++) begin
        new_line[port] = update_valid_i[port] && first_bit(
          update_i[port].kind,
          update_i[port].rd[thread],
          update_i[port].wr[thread],
          old_rd_i[port][thread],
          old_wr_i[port][thread]
        );
      end
    end

    // Count and room from the flops only
    assign total = int'(count_q[thread]) + int'(step_q[thread]);
    assign full = total > Limit;
    assign room = full ? 0 : Limit - total;

    // Both load pipes setting R on one line count it once, and so does a
    // load's R update that meets the store's W update on the line
    assign shared = new_line[UpdateLd0] && new_line[UpdateLd1] && same_line;
    assign store_shared = new_line[UpdateSt] && ((new_line[UpdateLd0] && store_line[0]) ||
        (new_line[UpdateLd1] && store_line[1]));
    assign tracking = thread_state_i[thread].active && thread_state_i[thread].constrained &&
        !thread_state_i[thread].doomed;
    assign step = $countones(new_line) - int'(shared) - int'(store_shared);

    assign capacity_o[thread] = tracking && !full && step > room;

    always_comb begin
      count_d[thread] = full ? CountFull : count_t'(total);
      step_d[thread]  = tracking ? step_t'(step) : '0;
      if (!thread_state_i[thread].active || flash_i.commit[thread] ||
          flash_i.rollback[thread]) begin
        count_d[thread] = '0;
        step_d[thread]  = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      step_q  <= '0;
    end else begin
      count_q <= count_d;
      step_q  <= step_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  for (genvar thread = 0; thread < Threads; thread++) begin : gen_check
    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[thread] <= CountFull);

    a_capacity_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        capacity_o[thread] |=> !capacity_o[thread]);

    a_idle_count_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !thread_state_i[thread].active |=> count_q[thread] == '0 && step_q[thread] == '0);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
