// =============================================================================
// stv_mshr_copy.sv : Clean copy of a dirty line before speculation
// =============================================================================

module stv_mshr_copy
  import stv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Copy requests from the store pipe
    input  logic                       copy_valid_i,
    input  copy_req_t                  copy_i,
    input  logic                       copy_allowed_i,
    input  logic                       copy_stale_i,
    output logic                       copy_ready_o,
    input  logic                       copy_live_i,
    output logic                       copy_done_o,
    output line_lock_t                 lock_o,
    output way_t                       lock_way_o,
    input  set_lock_t  [LockSlots-1:0] snp_set_lock_i,

    // Flush of an error-marked line
    input logic               flush_valid_i,
    input set_t               flush_set_i,
    input way_t               flush_way_i,
    input logic [Threads-1:0] rollback_i,

    // Data array
    output logic           line_rd_valid_o,
    output line_read_req_t line_rd_o,
    input  logic           line_rd_ready_i,
    input  logic           line_rd_rsp_valid_i,
    // The corrected mask is for the data unit's own counters
    // verilator lint_off UNUSEDSIGNAL
    input  line_read_rsp_t line_rd_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    // Writeback buffer and line state
    output logic         wb_alloc_valid_o,
    output wb_alloc_t    wb_alloc_o,
    input  logic         wb_alloc_ready_i,
    output logic         clean_valid_o,
    output line_update_t clean_o,
    input  logic         clean_ready_i,
    output logic         store_wake_o
);

  localparam int unsigned SettleCycles = 1;
  localparam int unsigned MarkWait = 3;

  typedef enum logic [2:0] {
    C_IDLE   = 3'd0,
    C_SETTLE = 3'd1,
    C_READ   = 3'd2,
    C_WAIT   = 3'd3,
    C_ALLOC  = 3'd4,
    C_CLEAN  = 3'd5,
    C_SKIP   = 3'd6,
    C_WATCH  = 3'd7
  } copy_state_e;

  copy_state_e       state_q;
  copy_req_t         copy_q;
  logic        [1:0] settle_q;
  line_data_t        data_q;
  line_mask_t        poison_q;
  logic              set_locked;
  logic              marked;
  logic              marked_here;
  logic              drop_q;
  logic              notice_q;
  logic              cleaned_q;
  logic              keep_q;
  logic              done_q;
  logic              clean_done;
  logic        [1:0] rollback_wait_q;
  logic              mark_wait;
  logic              allowed_q;
  logic              clean_q;
  logic              clean_taken_q;

  always_comb begin
    set_locked = 1'b0;
    for (int unsigned slot = 0; slot < LockSlots; slot++) begin
      set_locked |= snp_set_lock_i[slot].valid && snp_set_lock_i[slot].set == copy_q.set;
    end
  end

  // A marked line may leave only as the poisoned WB_FULL, so the copy is
  // dropped if a mark is seen before its line read answers. The flush names
  // only the lowest marked line, and every mark rolls back both threads, so a
  // rollback while any line is marked drops the copy too. Once the line has
  // been read, only the flush naming it counts, because the poisoned WB_FULL
  // gives the line up at the home node.
  assign marked_here = flush_valid_i && flush_set_i == copy_q.set && flush_way_i == copy_q.way;
  assign marked = marked_here || (flush_valid_i && rollback_i != '0);

  // The writeback buffer holds a copy's REQ over the same rollback window,
  // so a mark seen then still reaches the copy before it leaves
  assign mark_wait = |rollback_i || rollback_wait_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollback_wait_q <= '0;
    end else if (|rollback_i) begin
      rollback_wait_q <= 2'(MarkWait);
    end else if (rollback_wait_q != '0) begin
      rollback_wait_q <= rollback_wait_q - 1'b1;
    end
  end

  // The ready leaves flops, so a request is taken at the earliest in its
  // second cycle. A request withdrawn or taken shows a low valid or a busy
  // engine first, so the flop always judged the request that is offered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allowed_q <= 1'b0;
    end else begin
      allowed_q <= copy_valid_i && copy_allowed_i && !(copy_valid_i && copy_ready_o);
    end
  end

  assign copy_ready_o = state_q == C_IDLE && allowed_q;
  assign lock_o.valid = !(state_q inside {C_IDLE, C_SKIP, C_WATCH}) && !cleaned_q;
  assign lock_o.addr = copy_q.addr;
  assign lock_way_o = copy_q.way;

  // Line read
  assign line_rd_valid_o = state_q == C_READ;

  always_comb begin
    line_rd_o      = '0;
    line_rd_o.kind = LINE_RD_COPY;
    line_rd_o.set  = copy_q.set;
    line_rd_o.way  = copy_q.way;
    line_rd_o.addr = copy_q.addr;
  end

  // Writeback entry that keeps the line exclusive. A mark seen after the
  // entry was taken sends the line's poisoned WB_FULL, which the buffer puts
  // in place of the copy.
  assign wb_alloc_valid_o = state_q == C_ALLOC;

  always_comb begin
    wb_alloc_o        = '0;
    wb_alloc_o.kind   = notice_q ? WB_KIND_FULL : WB_KIND_KEEP_EXCL;
    wb_alloc_o.addr   = copy_q.addr;
    wb_alloc_o.data   = data_q;
    wb_alloc_o.poison = notice_q ? '1 : poison_q;
  end

  // Line becomes clean. A copy whose stores wait in the store data buffer
  // leaves the line dirty instead and releases them, because they are written
  // after the copy and memory does not have them. Whether they still wait is
  // sampled as the writeback entry is taken. The clean leaves a flop, and it
  // is set from the snoop set locks that cover the next cycle, from the cycle
  // in which the writeback entry is taken on. A clean that the install update
  // port takes from it is offered again.
  logic clean_next;

  assign clean_valid_o = clean_q;
  assign clean_done = state_q == C_CLEAN && !drop_q && (keep_q || (clean_q && clean_ready_i));
  assign clean_next = !set_locked && !drop_q && !marked_here &&
      ((state_q == C_CLEAN && !keep_q && !clean_done) ||
       (state_q == C_ALLOC && wb_alloc_ready_i && !notice_q && !copy_live_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_q       <= 1'b0;
      clean_taken_q <= 1'b0;
    end else begin
      clean_q       <= clean_next;
      clean_taken_q <= state_q == C_CLEAN && !drop_q && clean_q && clean_ready_i;
    end
  end

  always_comb begin
    clean_o      = '0;
    clean_o.kind = UPD_CLEAN;
    clean_o.set  = copy_q.set;
    clean_o.way  = copy_q.way;
    clean_o.addr = copy_q.addr;
  end

  // The wake of a CLEAN that the port took leaves a flop one cycle after it,
  // so that the port's ready does not reach the output
  assign store_wake_o = state_q == C_SKIP || (state_q == C_CLEAN && !drop_q && keep_q) ||
                        clean_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= clean_done && keep_q;
    end
  end

  assign copy_done_o = done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= C_IDLE;
      copy_q    <= '0;
      settle_q  <= '0;
      drop_q    <= 1'b0;
      notice_q  <= 1'b0;
      cleaned_q <= 1'b0;
      keep_q    <= 1'b0;
    end else begin
      unique case (state_q)
        C_IDLE: begin
          if (copy_valid_i && copy_ready_o) begin
            copy_q    <= copy_i;
            settle_q  <= 2'(SettleCycles);
            drop_q    <= 1'b0;
            notice_q  <= 1'b0;
            cleaned_q <= 1'b0;
            keep_q    <= 1'b0;
            // A line replaced while its copy waited is not copied, and its
            // store is woken to look it up again
            state_q  <= copy_stale_i ? C_SKIP : C_SETTLE;
          end
        end

        // Lookups already in flight finish before the read is asked for
        C_SETTLE: begin
          settle_q <= settle_q - 1'b1;
          if (marked) begin
            state_q <= C_SKIP;
          end else if (settle_q == 2'd1) begin
            state_q <= C_READ;
          end
        end

        // An offered line read cannot be withdrawn, so a mark seen from here
        // on drops the copy when the read answers
        C_READ: begin
          drop_q <= drop_q || marked;
          if (line_rd_ready_i) begin
            state_q <= C_WAIT;
          end
        end

        C_WAIT: begin
          drop_q <= drop_q || marked;
          if (line_rd_rsp_valid_i) begin
            state_q <= (drop_q || marked) ? C_SKIP : C_ALLOC;
          end
        end

        C_ALLOC: begin
          drop_q <= drop_q || marked_here;
          if (wb_alloc_ready_i) begin
            if (!notice_q) begin
              state_q <= C_CLEAN;
              keep_q  <= copy_live_i;
            end else begin
              state_q <= cleaned_q ? C_IDLE : C_SKIP;
            end
          end
        end

        // A marked line stays dirty, and its flush writes it back
        C_CLEAN: begin
          if (clean_done) begin
            cleaned_q <= 1'b1;
            if (marked_here) begin
              notice_q <= 1'b1;
              state_q  <= C_ALLOC;
            end else begin
              state_q <= mark_wait ? C_WATCH : C_IDLE;
            end
          end else if (drop_q || marked_here) begin
            drop_q   <= 1'b1;
            notice_q <= 1'b1;
            state_q  <= C_ALLOC;
          end
        end

        C_WATCH: begin
          if (marked_here) begin
            notice_q <= 1'b1;
            state_q  <= C_ALLOC;
          end else if (!mark_wait) begin
            state_q <= C_IDLE;
          end
        end

        C_SKIP: state_q <= C_IDLE;

        default: state_q <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == C_WAIT && line_rd_rsp_valid_i) begin
      data_q   <= line_rd_rsp_i.data;
      poison_q <= line_rd_rsp_i.poison;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  // A request may be withdrawn when its transaction aborts
  a_copy_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_valid_i && !copy_ready_o && state_q == C_IDLE |=> !copy_valid_i || $stable(
      copy_i
  ));

  a_line_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_rd_valid_o && !line_rd_ready_i |=> line_rd_valid_o && $stable(
      line_rd_o
  ));

  a_wb_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid_o && !wb_alloc_ready_i |=> wb_alloc_valid_o && $stable(
      wb_alloc_o
  ));

  a_lock_until_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q inside {C_IDLE, C_SKIP}) && !cleaned_q && !clean_done |=>
      lock_o.valid || state_q == C_SKIP);

  a_marked_stays_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_q |-> !clean_valid_o);

  a_clean_in_clean_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clean_valid_o |-> state_q == C_CLEAN);

  // A copy marked before its read answers is never offered
  a_marked_not_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == C_WAIT && line_rd_rsp_valid_i && (drop_q || marked) |=> state_q == C_SKIP);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
