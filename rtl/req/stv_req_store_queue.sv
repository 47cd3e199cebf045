// =============================================================================
// stv_req_store_queue.sv : Stores of one thread not yet performed
// =============================================================================

module stv_req_store_queue
  import stv_pkg::*;
  import stv_req_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         push_i,
    input  store_entry_t push_entry_i,
    output logic         full_o,
    output logic         empty_o,

    // Issue into S0, oldest unissued entry first
    output logic         issue_valid_o,
    // Every entry is issued and the queue is not parked
    output logic         caught_up_o,
    output store_entry_t issue_entry_o,
    input  logic         issue_i,

    // S2 outcome for the head entry
    input logic      pop_i,
    input logic      rewind_i,
    input logic      park_i,
    // Wake events that can end the cause of this park, and a wake in the
    // park cycle that ends it already
    input wake_set_t park_wake_i,
    input logic      park_woken_i,
    input wake_set_t wake_i,
    input logic      flush_i,

    // A store parked on an interlock or an escalation hold is replayed in
    // any cycle in which neither holds for its line
    input logic park_level_i,
    input logic level_clear_i,

    // A store parked on its own miss listens only for MSHR wakes of its
    // line, unless the miss turns out to have been refused
    input logic       park_line_i,
    input logic       refused_i,
    input logic       line_wake_valid_i,
    input line_addr_t line_wake_addr_i,

    output queue_view_t [Depth-1:0] view_o
);

  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned ParkLimit = 63;

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [CountBits-1:0] count_t;

  store_entry_t       entries_q    [Depth];
  count_t             count_q;
  count_t             issued_q;
  logic               parked_q;
  logic         [5:0] park_timer_q;
  wake_set_t          wake_mask_q;
  logic               line_mask_q;
  logic               level_mask_q;
  logic               line_woken;
  logic               wake;

  logic               push;
  logic               pop;

  assign push = push_i && !full_o;
  assign pop = pop_i && !empty_o;
  assign full_o = count_q == count_t'(Depth);
  assign empty_o = count_q == '0;

  // ===========================================================================
  // Entries
  // ===========================================================================

  // The head is always entry 0 and a pop shifts the rest down, so the
  // forwarding view and the head line are read from flops without a pointer.
  ptr_t push_index;

  assign push_index = flush_i ? '0 : ptr_t'(count_q - count_t'(pop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= count_t'(push);
    end else begin
      count_q <= count_q + count_t'(push) - count_t'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop && !flush_i) begin
      for (int unsigned i = 0; i + 1 < Depth; i++) begin
        entries_q[i] <= entries_q[i+1];
      end
    end
    if (push) begin
      entries_q[push_index] <= push_entry_i;
    end
  end

  // ===========================================================================
  // Issue and park
  // ===========================================================================

  // issued_q counts entries from the head that are in S0 to S2. A rewind
  // sends the head back through the pipe and drops the younger ones.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else if (flush_i || rewind_i || park_i) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_q + count_t'(issue_i) - count_t'(pop);
    end
  end

  wake_set_t  wake_mask;
  line_addr_t head_line;

  assign wake_mask = refused_i ? wake_set_t'(1 << WakeMshr) : wake_mask_q;
  assign head_line = line_of(entries_q[0].addr);
  assign line_woken = line_mask_q && !refused_i && line_wake_valid_i
                      && line_wake_addr_i == head_line;
  assign wake = parked_q && ((wake_i & wake_mask) != '0 || line_woken
                             || (level_mask_q && level_clear_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= 1'b0;
      park_timer_q <= '0;
      wake_mask_q <= '0;
      line_mask_q <= 1'b0;
      level_mask_q <= 1'b0;
    end else if (flush_i || wake) begin
      parked_q <= 1'b0;
      park_timer_q <= '0;
    end else if (park_i) begin
      parked_q <= !park_woken_i;
      park_timer_q <= '0;
      wake_mask_q <= park_wake_i;
      line_mask_q <= park_line_i;
      level_mask_q <= park_level_i;
    end else if (parked_q) begin
      if (refused_i) begin
        wake_mask_q <= wake_set_t'(1 << WakeMshr);
        line_mask_q <= 1'b0;
      end
      // A parked store also retries after a time-out, so that a wake event
      // missed by a refused miss or copy cannot stall the thread. A store on
      // its own taken miss waits for its line's wake instead, because each
      // retried lookup would make the line most recently used and keep it
      // from eviction while its UPGRADE is out.
      park_timer_q <= park_timer_q + 1'b1;
      if (park_timer_q == 6'(ParkLimit) && !(line_mask_q && !refused_i)) begin
        parked_q <= 1'b0;
      end
    end
  end

  assign issue_valid_o = issued_q < count_q && !parked_q;
  assign caught_up_o   = issued_q == count_q && !parked_q;
  assign issue_entry_o = entries_q[ptr_t'(issued_q)];

  // ===========================================================================
  // Forwarding view, oldest first
  // ===========================================================================

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      view_o[i].valid = count_t'(i) < count_q;
      view_o[i].addr  = word_of(entries_q[i].addr);
      view_o[i].mask  = entries_q[i].mask;
      view_o[i].data  = entries_q[i].data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o);

  a_issue_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issued_q <= count_q);

  a_issue_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i |-> issue_valid_o || (push_i && caught_up_o));

  a_pop_only_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> issued_q != '0);

  // Every entry of a thread shares one tracked flag, because a TX operation
  // leaves only when the queue is empty.
  a_one_tracked_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && !empty_o |-> push_entry_i.tracked == entries_q[ptr_t'(count_q-1'b1)].tracked);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
