// =============================================================================
// stv_req_miss_table.sv : Lines with load misses waiting for their wake
// =============================================================================

module stv_req_miss_table
  import stv_pkg::*;
#(
    parameter int unsigned Entries = 20
) (
    input logic clk_i,
    input logic rst_ni,

    // A load miss taken by an MSHR, and a woken load that has read its word
    input logic       [1:0] miss_i,
    input logic       [1:0] done_i,
    input thread_t    [1:0] thread_i,
    input load_id_t   [1:0] id_i,
    input line_addr_t [1:0] line_i,
    // A miss of that line and thread waiting for the MSHR's answer, and a
    // refused one
    input logic       [1:0] wait_i,
    input logic       [1:0] refused_i,

    // Load misses sent to the MSHR, which wait for its answer in the next cycle
    input logic       [1:0] request_i,
    input thread_t    [1:0] request_thread_i,
    input line_addr_t [1:0] request_line_i,

    // The store in S1 asks for its line, and the answer holds for its S2 cycle
    input  thread_t    query_thread_i,
    input  line_addr_t query_line_i,
    output logic       query_hit_o,

    // An entry was freed in the previous cycle
    output logic released_o
);

  localparam int unsigned CountBits = 8;
  localparam int unsigned LoadIds = 1 << LoadIdBits;

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [CountBits-1:0] count_t;

  logic        [Entries-1:0] valid_q;
  thread_t     [Entries-1:0] thread_q;
  line_addr_t  [Entries-1:0] line_q;
  count_t      [Entries-1:0] count_q;

  // ===========================================================================
  // Match and allocation
  // ===========================================================================

  entry_mask_t [        1:0] match;
  entry_mask_t [        1:0] alloc;
  logic        [        1:0] need_alloc;
  logic                      same_line;
  entry_mask_t               first_free;
  entry_mask_t               second_free;

  assign same_line = thread_i[0] == thread_i[1] && line_i[0] == line_i[1];

  // The two lowest free entries come from the flops alone, and the late miss
  // flags only choose between them
  always_comb begin
    entry_mask_t rest;
    first_free = '0;
    second_free = '0;
    rest = ~valid_q;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (rest[e] && first_free == '0) begin
        first_free[e] = 1'b1;
      end
    end
    rest = rest & ~first_free;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (rest[e] && second_free == '0) begin
        second_free[e] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        match[p][e] = valid_q[e] && thread_q[e] == thread_i[p] && line_q[e] == line_i[p];
      end
    end
    // A second new line in the cycle takes the next free entry
    need_alloc[0] = miss_i[0] && match[0] == '0;
    need_alloc[1] = miss_i[1] && match[1] == '0 && !(need_alloc[0] && same_line);
    alloc[0] = need_alloc[0] ? first_free : '0;
    alloc[1] = !need_alloc[1] ? '0 : need_alloc[0] ? second_free : first_free;
  end

  // ===========================================================================
  // Overflow
  // ===========================================================================

  // A miss that finds no free entry is counted for its whole thread, and
  // holds every store of that thread until its load has been woken. Every
  // load keeps a flag of where it was counted, and its wake is charged there.
  // A match on the line is not enough, because a later miss of the same line
  // can take an entry while the overflowed load still waits.
  count_t [Threads-1:0]              overflow_q;
  logic   [Threads-1:0][LoadIds-1:0] overflowed_q;
  logic   [        1:0]              overflow_miss;
  logic   [        1:0]              overflow_done;
  logic   [        1:0]              entry_done;

  // A second miss of the first one's new line goes where the first went
  assign overflow_miss[0] = need_alloc[0] && alloc[0] == '0;
  assign overflow_miss[1] = (need_alloc[1] && alloc[1] == '0)
                            || (miss_i[1] && need_alloc[0] && same_line && alloc[0] == '0);

  for (genvar p = 0; p < 2; p++) begin : gen_overflow
    assign overflow_done[p] = done_i[p] && overflowed_q[thread_i[p]][id_i[p]];
    assign entry_done[p]    = done_i[p] && !overflowed_q[thread_i[p]][id_i[p]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflowed_q <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (miss_i[p]) begin
          overflowed_q[thread_i[p]][id_i[p]] <= overflow_miss[p];
        end
      end
    end
  end

  count_t [Threads-1:0]      overflow_next;
  logic   [Threads-1:0][1:0] overflow_up;
  logic   [Threads-1:0][1:0] overflow_down;

  always_comb begin
    for (int unsigned t = 0; t < Threads; t++) begin
      overflow_up[t]   = '0;
      overflow_down[t] = '0;
      for (int unsigned p = 0; p < 2; p++) begin
        if (thread_i[p] == thread_t'(t)) begin
          overflow_up[t]   = overflow_up[t] + 2'(overflow_miss[p]);
          overflow_down[t] = overflow_down[t] + 2'(overflow_done[p]);
        end
      end
      overflow_next[t] = overflow_q[t] + count_t'(overflow_up[t]) - count_t'(overflow_down[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else begin
      overflow_q <= overflow_next;
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  entry_mask_t                    release_mask;
  entry_mask_t                    clear;
  count_t      [Entries-1:0]      count_next;
  logic        [Entries-1:0][1:0] count_up;
  logic        [Entries-1:0][1:0] count_down;
  logic                           released_q;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      count_up[e]   = '0;
      count_down[e] = '0;
      for (int unsigned p = 0; p < 2; p++) begin
        if (miss_i[p] && (match[p][e] || alloc[p][e] || (p == 1 && same_line && alloc[0][e]))) begin
          count_up[e] = count_up[e] + 1'b1;
        end
        if (entry_done[p] && match[p][e]) begin
          count_down[e] = count_down[e] + 1'b1;
        end
      end
      count_next[e] = count_q[e] + count_t'(count_up[e]) - count_t'(count_down[e]);
    end
  end

  // An entry empties when its count equals its dones less its new misses.
  // The count is compared with every possible difference, and the late miss
  // and done flags only select the result.
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      logic [1:0] added;
      logic [1:0] done;
      logic [3:0] step;
      added = 2'(miss_i[0] && match[0][e]) + 2'(miss_i[1] && match[1][e]);
      done  = count_down[e];
      step  = {added, done};
      unique case (step)
        4'b00_00, 4'b01_01, 4'b10_10: clear[e] = count_q[e] == count_t'(0);
        4'b00_01, 4'b01_10:           clear[e] = count_q[e] == count_t'(1);
        4'b00_10:                     clear[e] = count_q[e] == count_t'(2);
        4'b01_00, 4'b10_01:           clear[e] = count_q[e] == '1;
        4'b10_00:                     clear[e] = count_q[e] == count_t'(-2);
        default:                      clear[e] = 1'b0;
      endcase
      release_mask[e] = valid_q[e] && done != '0 && count_q[e] == count_t'(done);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      count_q <= '0;
      released_q <= 1'b0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (alloc[0][e] || alloc[1][e]) begin
          valid_q[e] <= 1'b1;
        end else if (valid_q[e] && clear[e]) begin
          valid_q[e] <= 1'b0;
        end
      end
      count_q <= count_next;
      released_q <= release_mask != '0 || overflow_done != '0 || refused_i != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (alloc[p][e]) begin
          thread_q[e] <= thread_i[p];
          line_q[e]   <= line_i[p];
        end
      end
    end
  end

  // The release is registered to keep the MSHR's accept off the store wake
  // path. A store that parks in the release cycle is woken one cycle later.
  // A refused miss counts as a release, because a store can have parked on
  // it while it waited for its answer.
  assign released_o = released_q;

  // ===========================================================================
  // Store query
  // ===========================================================================

  // The answer is taken from the table as it will be after the edge and
  // registered, so the store's S2 outcome starts from a flop. A miss counted
  // now matches as the entry or overflow it joins. A miss sent now waits for
  // the MSHR's answer in the next cycle, and a woken load that misses again
  // is still held by its entry, so counting its request is harmless.
  entry_mask_t       query_stay;
  logic        [1:0] query_new;
  logic        [1:0] query_request;
  logic              query_hit_d;
  logic              query_hit_q;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      query_stay[e] = valid_q[e] && !clear[e] && thread_q[e] == query_thread_i
                      && line_q[e] == query_line_i;
    end
    for (int unsigned p = 0; p < 2; p++) begin
      query_new[p] = miss_i[p] && thread_i[p] == query_thread_i && line_i[p] == query_line_i;
      query_request[p] = request_i[p] && request_thread_i[p] == query_thread_i
                         && request_line_i[p] == query_line_i;
    end
    query_hit_d = overflow_next[query_thread_i] != '0 || query_stay != '0 || query_new != '0
                  || query_request != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_hit_q <= 1'b0;
    end else begin
      query_hit_q <= query_hit_d;
    end
  end

  assign query_hit_o = query_hit_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  for (genvar p = 0; p < 2; p++) begin : gen_assert
    // A woken load was counted when it missed
    a_done_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) entry_done[p] |-> match[p] != '0);

    // Every miss that waits for its answer was seen by the query a cycle ahead
    a_wait_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_i[p] |-> $past(
        {request_i[p], request_thread_i[p], request_line_i[p]}
    ) == {1'b1, thread_i[p], line_i[p]});
  end

  // New entries are taken only from free ones
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((alloc[0] | alloc[1]) & valid_q) == '0);

  a_alloc_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc[0] & alloc[1]) == '0);

  // No count wraps, and none holds more loads than a thread has load ids
  typedef logic [CountBits+1:0] wide_count_t;

  for (genvar t = 0; t < Threads; t++) begin : gen_assert_overflow
    a_overflow_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wide_count_t'(overflow_q[t]) + wide_count_t'(overflow_up[t])
        - wide_count_t'(overflow_down[t]) <= wide_count_t'(LoadIds));

    a_overflow_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_q[t] <= count_t'(LoadIds));
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_assert_count
    a_count_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wide_count_t'(count_q[e]) + wide_count_t'(count_up[e])
        - wide_count_t'(count_down[e]) <= wide_count_t'(LoadIds));

    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[e] <= count_t'(LoadIds));

    a_free_entry_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_q[e] |-> count_q[e] == '0);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
