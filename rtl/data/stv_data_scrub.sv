// =============================================================================
// stv_data_scrub.sv : Background scrubber of the data banks
// =============================================================================

module stv_data_scrub
  import stv_pkg::*;
  import stv_secded_pkg::check_bits;
  import stv_secded_pkg::syndrome_t;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the scrub fields of the control word, the valid, dirty and W
    // bits of the line state and the commit bits of the flash are used
    // verilator lint_off UNUSEDSIGNAL
    input ras_ctrl_t ras_ctrl_i,

    // Line under scrub and its flops
    output set_t                        set_o,
    output way_t                        way_o,
    input  line_state_t                 state_i,
    input  flash_t                      flash_i,
    // verilator lint_on UNUSEDSIGNAL
    input  thread_state_t [Threads-1:0] thread_state_i,

    // Tag read of the line under scrub
    output logic       tag_valid_o,
    input  logic       tag_ready_i,
    input  logic       tag_rsp_valid_i,
    input  line_addr_t tag_addr_i,
    input  logic       tag_error_i,

    // Interlock of the line while it is acted on
    output line_lock_t                 lock_o,
    output logic                       store_wake_o,
    input  line_lock_t [LockSlots-1:0] mshr_lock_i,
    input  line_lock_t [LockSlots-1:0] snp_lock_i,

    // Bank read, one word at a time
    output logic                                         rd_valid_o,
    output logic  [     BankBits-1:0]                    rd_bank_o,
    output logic  [row_bits(Cfg)-1:0]                    rd_row_o,
    input  logic                                         rd_grant_i,
    input  code_t [        Banks-1:0]                    bank_rdata_i,
    input  logic  [        Banks-1:0]                    bank_we_i,
    input  logic  [        Banks-1:0][row_bits(Cfg)-1:0] bank_row_i,

    // Actions
    output logic                             wb_valid_o,
    output logic         [     BankBits-1:0] wb_bank_o,
    output logic         [row_bits(Cfg)-1:0] wb_row_o,
    output code_t                            wb_code_o,
    input  logic                             wb_ready_i,
    output logic                             update_valid_o,
    output line_update_t                     update_o,
    output logic                             abort_valid_o,
    output abort_req_t                       abort_o,
    output logic                             event_valid_o,
    output err_event_t                       event_o,
    input  logic                             event_ready_i
);

  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned WayBits = way_bits(Cfg);
  localparam int unsigned RowBits = row_bits(Cfg);
  localparam int unsigned WordIndexBits = $clog2(LineWords);

  // A load past its lock check in T+1 reads in T+2 and applies its own error
  // policy by T+4, so the action waits three cycles behind the lock.
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned ReleaseCycles = 2;
  localparam int unsigned CountBits = 2;

  typedef logic [RowBits-1:0] row_t;

  typedef enum logic [3:0] {
    WAIT,
    CHECK,
    READ,
    CAPTURE,
    DECIDE,
    TAG,
    TAG_WAIT,
    SETTLE,
    ACT,
    ISSUE,
    RELEASE
  } state_e;

  state_e                         state_q;
  logic       [             15:0] timer_q;
  logic       [      SetBits-1:0] set_q;
  logic       [      WayBits-1:0] way_q;
  logic       [WordIndexBits-1:0] word_q;
  syndrome_t                      syndrome_q;
  logic                           cancel_q;
  logic                           gone_q;
  line_addr_t                     addr_q;
  logic       [    CountBits-1:0] count_q;
  logic                           invalidated_q;
  logic       [     BankBits-1:0] bank;
  logic       [     BankBits-1:0] capture_bank_q;
  row_t                           row;
  logic                           written_now;

  assign set_o = set_t'(set_q);
  assign way_o = way_t'(way_q);
  assign bank  = {set_o[0], word_q};
  assign row   = row_t'(((32'(set_o) >> 1) << WayBits) | 32'(way_o));

  // The bank read and the write checks after it select by their own copy of
  // the bank, which keeps the wide selects off the bank outputs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_bank_q <= '0;
    end else if (state_q == READ) begin
      capture_bank_q <= bank;
    end
  end

  assign written_now = bank_we_i[capture_bank_q] && bank_row_i[capture_bank_q] == row;

  // ===========================================================================
  // Word check
  // ===========================================================================

  word_t   data;
  logic    nonzero;
  logic    corrected;
  logic    uncorrectable;
  logic    poison;
  code_t   repair_code;
  code_t   repair_code_q;
  thread_t owner;

  // The word is checked and corrected as it arrives, and encoded again from
  // the flops in DECIDE, so that the actions and the event leave from flops.
  assign nonzero = |syndrome_q;

  stv_secded_enc u_enc (
      .data_i  (data),
      .poison_i(uncorrectable),
      .code_o  (repair_code)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == DECIDE) begin
      repair_code_q <= repair_code;
    end
  end

  assign owner = state_i.wr[1] ? 1'b1 : 1'b0;

  // ===========================================================================
  // Interlock
  // ===========================================================================

  // The line is left alone when another unit holds it, because a snoop
  // action or an eviction waits for this lock and must not wait in turn.
  logic held_elsewhere;

  always_comb begin
    held_elsewhere = 1'b0;
    for (int unsigned slot = 0; slot < LockSlots; slot++) begin
      if ((mshr_lock_i[slot].valid && mshr_lock_i[slot].addr == addr_q)
          || (snp_lock_i[slot].valid && snp_lock_i[slot].addr == addr_q)) begin
        held_elsewhere = 1'b1;
      end
    end
  end

  assign lock_o.valid = state_q inside {SETTLE, ACT, ISSUE, RELEASE};
  assign lock_o.addr  = addr_q;

  // ===========================================================================
  // Action
  // ===========================================================================

  // Poisoned words and words written since their read are left alone
  logic found;
  logic line_gone;
  logic act_report;
  logic act_fix;
  logic act_abort;
  logic act_invalidate;
  logic act_done;

  assign line_gone = gone_q || !state_i.valid;
  assign found = !cancel_q && !line_gone && (corrected || uncorrectable);

  // The action is decided from the live line state, locks and thread state
  // in ACT and ISSUE, and taken in ISSUE from the registered decision, so
  // that no input reaches an output. The decision is one cycle old, while
  // stores stay parked and evictions and snoop actions wait on the lock. An
  // abort carries the sampled sequence number, which the abort unit checks.
  logic    plan_report_q;
  logic    plan_fix_q;
  logic    plan_abort_q;
  logic    plan_invalidate_q;
  thread_t plan_owner_q;
  seq_t    plan_seq_q;
  logic    plan_report;
  logic    plan_abort;

  // A W bit seen in the owner's commit flash clears at this edge, so the
  // line is handled as one outside write sets, with no abort.
  assign plan_report = state_q inside {ACT, ISSUE} && found && !written_now && !held_elsewhere;
  assign plan_abort  = plan_report && uncorrectable && state_i.wr != '0 && !flash_i.commit[owner];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_report_q <= 1'b0;
      plan_fix_q <= 1'b0;
      plan_abort_q <= 1'b0;
      plan_invalidate_q <= 1'b0;
    end else begin
      plan_report_q <= plan_report;
      plan_fix_q <= plan_report && (corrected || (uncorrectable && state_i.dirty && !plan_abort));
      plan_abort_q <= plan_abort;
      plan_invalidate_q <= plan_report && uncorrectable && !state_i.dirty && !plan_abort;
    end
  end

  always_ff @(posedge clk_i) begin
    plan_owner_q <= owner;
    plan_seq_q   <= thread_state_i[owner].seq;
  end

  // An abort issued in the owner's commit flash finds the transaction closed
  // and is dropped. ISSUE is then held for one more cycle to act on the plan
  // of this cycle, which already sees the flash, and the event is not sent
  // again.
  logic reported_q;
  logic abort_missed;

  // The event and write-back slots of stv_data are filled only from here, so
  // a slot that was free in the last cycle and was not filled is still free.
  // The readies are used from flops for that reason, which keeps the slots
  // off the action outputs. A slot that frees in the cycle of an action
  // delays it by one cycle.
  logic event_ready_q;
  logic wb_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_ready_q <= 1'b0;
      wb_ready_q <= 1'b0;
    end else begin
      event_ready_q <= event_ready_i && !event_valid_o;
      wb_ready_q <= wb_ready_i && !wb_valid_o;
    end
  end

  assign act_report = state_q == ISSUE && plan_report_q;
  assign act_abort = act_report && plan_abort_q;
  assign act_fix = act_report && plan_fix_q;
  assign act_invalidate = act_report && plan_invalidate_q;
  assign act_done = !act_report || ((reported_q || event_ready_q) && (!act_fix || wb_ready_q));
  assign abort_missed = act_abort && act_done && flash_i.commit[plan_owner_q];

  assign rd_valid_o = state_q == READ;
  assign rd_bank_o = bank;
  assign rd_row_o = row;

  assign tag_valid_o = state_q == TAG;

  assign wb_valid_o = act_fix && wb_ready_q && (reported_q || event_ready_q);
  assign wb_bank_o = bank;
  assign wb_row_o = row;
  assign wb_code_o = repair_code_q;

  assign event_valid_o = act_report && !reported_q && event_ready_q && (!act_fix || wb_ready_q);
  always_comb begin
    event_o = '0;
    event_o.cls = corrected ? ERR_DATA_CE : ERR_DATA_UE;
    event_o.unit = UNIT_DATA;
    event_o.addr_valid = 1'b1;
    event_o.addr = {addr_q, word_q, 3'b000};
    event_o.syndrome = syndrome_q;
  end

  always_comb begin
    update_valid_o = act_invalidate && act_done;
    update_o = '0;
    update_o.kind = UPD_INVALIDATE;
    update_o.set = set_o;
    update_o.way = way_o;
    update_o.addr = addr_q;
  end

  always_comb begin
    abort_valid_o = act_abort && act_done;
    abort_o = '0;
    abort_o.thread = plan_owner_q;
    abort_o.seq = plan_seq_q;
    abort_o.cause = CAUSE_ECC;
    abort_o.addr_valid = 1'b1;
    abort_o.addr = addr_q;
  end

  // ===========================================================================
  // Walk
  // ===========================================================================

  // The timer runs freely, so that lines start at the programmed interval.
  // A start that falls while a line is still being walked waits for it.
  logic [15:0] interval;
  logic        tick;
  logic        due_q;
  logic        start;
  logic        last_word;

  assign interval = ras_ctrl_i.scrub_interval == '0 ? 16'd1 : ras_ctrl_i.scrub_interval;
  assign tick = ras_ctrl_i.scrub_enable && timer_q >= interval - 1'b1;
  assign start = state_q == WAIT && (tick || due_q);
  assign last_word = word_q == '1;

  // A word is left without action, or after its action and release
  logic leave;
  logic leave_line;

  always_comb begin
    leave = 1'b0;
    leave_line = last_word || line_gone;
    unique case (state_q)
      DECIDE:   leave = !found;
      TAG_WAIT: leave = tag_rsp_valid_i && tag_error_i;
      ISSUE:    leave = act_done && !act_report;
      RELEASE: begin
        leave = count_q == '0;
        leave_line = last_word || invalidated_q || !state_i.valid;
      end
      default:  leave = 1'b0;
    endcase
  end

  // Stores parked on the lock retry as it drops. Only the states that hold
  // the lock are decoded, which keeps the line state input off this output.
  assign store_wake_o = (state_q == ISSUE && act_done && !act_report)
      || (state_q == RELEASE && count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WAIT;
      timer_q <= '0;
      due_q <= 1'b0;
      set_q <= '0;
      way_q <= '0;
      word_q <= '0;
      cancel_q <= 1'b0;
      gone_q <= 1'b0;
      addr_q <= '0;
      count_q <= '0;
      invalidated_q <= 1'b0;
      reported_q <= 1'b0;
    end else begin
      if (!ras_ctrl_i.scrub_enable) begin
        timer_q <= '0;
        due_q   <= 1'b0;
      end else begin
        timer_q <= tick ? '0 : timer_q + 1'b1;
        due_q   <= (due_q || tick) && !start;
      end
      if (state_q inside {DECIDE, TAG, TAG_WAIT, SETTLE, ACT, ISSUE}) begin
        cancel_q <= cancel_q || written_now;
        gone_q   <= gone_q || !state_i.valid;
      end
      unique case (state_q)
        WAIT: begin
          if (start) begin
            state_q <= CHECK;
          end
        end
        CHECK: begin
          word_q <= '0;
          if (state_i.valid) begin
            state_q <= READ;
          end else begin
            state_q <= WAIT;
            {set_q, way_q} <= {set_q, way_q} + 1'b1;
          end
        end
        READ: begin
          if (rd_grant_i) begin
            state_q <= CAPTURE;
          end
        end
        CAPTURE: begin
          cancel_q <= written_now;
          gone_q   <= !state_i.valid;
          state_q  <= DECIDE;
        end
        DECIDE: begin
          if (found) begin
            state_q <= TAG;
          end
        end
        TAG: begin
          if (tag_ready_i) begin
            state_q <= TAG_WAIT;
          end
        end
        TAG_WAIT: begin
          if (tag_rsp_valid_i) begin
            addr_q  <= tag_addr_i;
            count_q <= CountBits'(SettleCycles - 1);
            state_q <= SETTLE;
          end
        end
        SETTLE: begin
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            state_q <= ACT;
          end
        end
        ACT: begin
          state_q <= ISSUE;
        end
        ISSUE: begin
          reported_q <= abort_missed || (reported_q && !act_done);
          if (act_done && act_report && !abort_missed) begin
            invalidated_q <= act_invalidate;
            count_q <= CountBits'(ReleaseCycles - 1);
            state_q <= RELEASE;
          end
        end
        default: begin
          if (count_q != '0) begin
            count_q <= count_q - 1'b1;
          end
        end
      endcase

      if (leave) begin
        word_q <= word_q + 1'b1;
        invalidated_q <= 1'b0;
        if (leave_line) begin
          state_q <= WAIT;
          {set_q, way_q} <= {set_q, way_q} + 1'b1;
        end else begin
          state_q <= READ;
        end
      end
    end
  end

  code_t     arriving;
  syndrome_t arriving_syndrome;
  word_t     arriving_data;
  logic      arriving_corrected;
  logic      arriving_uncorrectable;
  logic      arriving_poison;

  assign arriving = bank_rdata_i[capture_bank_q];
  assign arriving_syndrome = check_bits(arriving[WordBits-1:0]) ^ arriving[CodeBits-1:WordBits];

  stv_data_correct u_correct (
      .syndrome_i     (arriving_syndrome),
      .data_i         (arriving[WordBits-1:0]),
      .data_o         (arriving_data),
      .corrected_o    (arriving_corrected),
      .uncorrectable_o(arriving_uncorrectable),
      .poison_o       (arriving_poison)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == CAPTURE) begin
      syndrome_q <= arriving_syndrome;
      data <= arriving_data;
      corrected <= arriving_corrected;
      uncorrectable <= arriving_uncorrectable;
      poison <= arriving_poison;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_wake_on_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_wake_o == (lock_o.valid && leave));

  a_one_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {update_valid_o, abort_valid_o, wb_valid_o && wb_ready_i}
  ));

  a_capture_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(state_q inside {WAIT, CHECK, READ}) |-> capture_bank_q == bank);

  a_ready_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (event_ready_q |-> event_ready_i) and (wb_ready_q |-> wb_ready_i));

  a_poison_skipped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == ISSUE && act_report |-> !poison);

  logic [Threads-1:0] commit_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_seen_q <= '0;
    end else begin
      commit_seen_q <= flash_i.commit;
    end
  end

  a_abort_outside_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_valid_o |-> !commit_seen_q[abort_o.thread]);

  a_missed_abort_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reported_q |-> state_q == ISSUE && !plan_abort_q);

  a_decode_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == ACT && corrected |-> nonzero);

  // Every action is taken under the lock, after the settle cycles
  a_act_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o || abort_valid_o || wb_valid_o |-> lock_o.valid && $past(
      lock_o.valid, SettleCycles
  ));

  a_tag_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_valid_o && !tag_ready_i |=> tag_valid_o && $stable(
      set_o
  ) && $stable(
      way_o
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
