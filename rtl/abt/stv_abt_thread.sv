// =============================================================================
// stv_abt_thread.sv : Transaction state and TX operations of one thread
// =============================================================================

module stv_abt_thread
  import stv_pkg::*;
#(
    parameter stv_cfg_t                   Cfg          = StvDefaultCfg,
    parameter type                        tx_rsp_t     = stv_pkg::tx_rsp_t,
    parameter type                        abort_note_t = stv_pkg::abort_note_t,
    parameter int unsigned                Thread       = 0,
    parameter int unsigned                Requests     = AbortSources + Threads,
    parameter logic        [Requests-1:0] LateRequests = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // TX operation of this thread
    input  logic      op_accept_i,
    input  txop_req_t op_i,
    output logic      busy_o,
    output logic      rsp_valid_o,
    output tx_rsp_t   rsp_o,

    // Abort requests of every source
    input  logic        [Requests-1:0] request_valid_i,
    input  abort_req_t  [Requests-1:0] request_i,
    output logic                       note_valid_o,
    output abort_note_t                note_o,
    output logic                       signature_o,

    // Commit, flash and thread state
    input  logic          parity_error_i,
    input  logic          store_empty_i,
    output thread_state_t state_o,
    output logic          commit_o,
    output logic          rollback_o,
    output logic          committed_o,
    output logic          wake_o,
    output logic          live_end_o,

    // Escalation token
    output logic token_request_o,
    input  logic token_grant_i,
    output logic token_release_o
);

  localparam int unsigned CountBits = $clog2(Cfg.EscalateAborts + 1);
  localparam int unsigned WindowBits = $clog2(Cfg.RetryWindow + 1);
  localparam logic [CountBits-1:0] CountFull = CountBits'(Cfg.EscalateAborts);
  localparam logic [WindowBits-1:0] WindowLast = WindowBits'(Cfg.RetryWindow - 1);
  localparam depth_t MaxDepth = depth_t'(Cfg.MaxDepth);

  typedef logic [CountBits-1:0] count_t;
  typedef logic [WindowBits-1:0] window_t;

  if (Cfg.RetryWindow < 3) begin : gen_window_error
    $error("stv_abt_thread: RetryWindow %0d below 3", Cfg.RetryWindow);
  end

  function automatic logic is_conflict(abort_cause_e cause);
    return cause inside {CAUSE_CONFLICT_EXT, CAUSE_CONFLICT_SIB, CAUSE_CONFLICT_SELF};
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic               pending_q;
  // The thread of a stored operation is that of the instance
  // verilator lint_off UNUSEDSIGNAL
  txop_req_t          op_q;
  // verilator lint_on UNUSEDSIGNAL
  logic               commit_wait_q;
  depth_t             depth_q;
  logic               suspended_q;
  logic               doomed_q;
  logic               constrained_q;
  logic               escalated_q;
  logic               window_open_q;
  logic               window_closed_q;
  logic               window_closed_late_q;
  window_t            window_count_q;
  seq_t               seq_q;
  count_t             aborts_q;
  abort_cause_e       cause_q;
  logic         [7:0] code_q;
  logic               conflict_valid_q;
  line_addr_t         conflict_addr_q;

  logic               pending_d;
  logic               commit_wait_d;
  depth_t             depth_d;
  logic               suspended_d;
  logic               doomed_d;
  logic               constrained_d;
  logic               escalated_d;
  logic               window_open_d;
  logic               window_closed_d;
  window_t            window_count_d;
  seq_t               seq_d;
  count_t             aborts_d;
  abort_cause_e       cause_d;
  logic         [7:0] code_d;
  logic               conflict_valid_d;
  line_addr_t         conflict_addr_d;

  logic               active;

  assign active = depth_q != '0;

  // ===========================================================================
  // Abort arbitration
  // ===========================================================================

  // A request counts only for the current transaction while it is undoomed.
  // A snoop or sibling conflict against an escalated transaction inside its
  // window is held off by the requester and only opens the window here.
  // A late request was decided in the previous cycle, so it is judged by the
  // window of that cycle, as its requester judged it.
  logic         [Requests-1:0] live;
  logic         [Requests-1:0] in_window;
  logic         [Requests-1:0] held;
  logic                        request_win;
  abort_cause_e                request_cause;
  logic                        request_signature;
  logic                        request_addr_valid;
  line_addr_t                  request_addr;

  always_comb begin
    for (int source = 0; source < Requests; source++) begin
      live[source] = request_valid_i[source] && int'(request_i[source].thread) == Thread &&
          request_i[source].seq == seq_q && request_i[source].cause != CAUSE_NONE &&
          active && !doomed_q;
      in_window[source] = LateRequests[source] ? !window_closed_late_q : !window_closed_q;
      held[source] = live[source] && escalated_q && in_window[source] &&
          request_i[source].cause inside {CAUSE_CONFLICT_EXT, CAUSE_CONFLICT_SIB};
    end
  end

  // The cause is found by a priority encoder over the causes present, then
  // the lowest-numbered source with that cause gives the address
  localparam int unsigned Causes = int'(CAUSE_EXPLICIT) + 1;

  logic [  Causes-1:0] cause_present;
  logic [Requests-1:0] candidate;
  logic [Requests-1:0] chosen;

  always_comb begin
    cause_present = '0;
    for (int source = 0; source < Requests; source++) begin
      candidate[source] = live[source] && !held[source];
      if (candidate[source]) begin
        cause_present[request_i[source].cause] = 1'b1;
      end
    end

    request_cause = CAUSE_NONE;
    for (int cause = Causes - 1; cause > 0; cause--) begin
      if (cause_present[cause]) begin
        request_cause = abort_cause_e'(cause);
      end
    end
    request_win = cause_present != '0;

    chosen = '0;
    for (int source = Requests - 1; source >= 0; source--) begin
      if (candidate[source] && request_i[source].cause == request_cause) begin
        chosen = '0;
        chosen[source] = 1'b1;
      end
    end

    request_signature  = 1'b0;
    request_addr_valid = 1'b0;
    request_addr       = '0;
    for (int source = 0; source < Requests; source++) begin
      if (chosen[source]) begin
        request_signature  = request_i[source].signature;
        request_addr_valid = request_i[source].addr_valid;
        request_addr       = request_i[source].addr;
      end
    end
  end

  // ===========================================================================
  // TX operations
  // ===========================================================================

  logic         execute;
  logic         escalating;
  logic         own_abort;
  abort_cause_e own_cause;
  logic         abort_now;
  abort_cause_e abort_cause;
  logic         doomed_now;
  logic         start;
  logic         close;
  logic         commit;
  logic         respond;
  tx_status_e   status;

  // A state-word parity error in the cycle of a commit flash aborts the
  // transaction, and the flash becomes a rollback
  logic         commit_lost;
  logic         commit_constrained_q;

  assign commit_lost = commit_wait_q && parity_error_i;

  assign execute = pending_q && !commit_wait_q;
  assign escalating = op_q.op == OP_TXBEGIN && !active && op_q.constrained && aborts_q == CountFull;

  always_comb begin
    own_abort = 1'b0;
    own_cause = CAUSE_NONE;
    if (execute && active && !doomed_q) begin
      if (op_q.op == OP_TXABORT) begin
        own_abort = 1'b1;
        own_cause = CAUSE_EXPLICIT;
      end else if (op_q.op == OP_TXBEGIN && depth_q == MaxDepth) begin
        own_abort = 1'b1;
        own_cause = CAUSE_NEST_OVERFLOW;
      end
    end
  end

  assign abort_now = request_win || own_abort;
  assign abort_cause = (request_win && (!own_abort || request_cause <= own_cause)) ?
      request_cause : own_cause;
  assign doomed_now = doomed_q || abort_now;

  always_comb begin
    start = 1'b0;
    close = 1'b0;
    commit = 1'b0;
    respond = 1'b0;
    status = doomed_now ? TX_ABORTED : TX_OK;
    depth_d = depth_q;
    suspended_d = suspended_q;
    token_request_o = 1'b0;

    if (execute) begin
      unique case (op_q.op)
        OP_TXBEGIN: begin
          if (!active) begin
            token_request_o = escalating;
            start = !escalating || token_grant_i;
            respond = start;
            depth_d = start ? depth_t'(1) : depth_q;
          end else begin
            respond = 1'b1;
            if (depth_q != MaxDepth) begin
              depth_d = depth_q + depth_t'(1);
            end
          end
        end
        OP_TXEND: begin
          if (!active) begin
            respond = 1'b1;
          end else if (depth_q != depth_t'(1)) begin
            respond = 1'b1;
            depth_d = depth_q - depth_t'(1);
          end else if (doomed_now) begin
            respond = 1'b1;
            close   = 1'b1;
          end else if (store_empty_i) begin
            commit = 1'b1;
            close  = 1'b1;
          end
        end
        OP_TXABORT: begin
          respond = 1'b1;
          close   = active;
          status  = active ? TX_ABORTED : TX_OK;
        end
        OP_TXSUSPEND: begin
          respond = 1'b1;
          suspended_d = suspended_q || active;
        end
        OP_TXRESUME: begin
          respond = 1'b1;
          suspended_d = 1'b0;
        end
        default: begin
          respond = 1'b1;
        end
      endcase
    end

    if (close) begin
      depth_d = '0;
      suspended_d = 1'b0;
    end
  end

  assign pending_d = op_accept_i || (pending_q && !respond && !commit_wait_q);
  assign commit_wait_d = commit;

  // ===========================================================================
  // Thread flags, escalation count and RETRY window
  // ===========================================================================

  // The count gives the cycles since the opening decision, and the window
  // closes at the edge after its last cycle, so window_closed_q reaches every
  // requester from a flop in the first cycle outside.
  logic    window_end;
  logic    window_opens;
  window_t window_start;

  assign window_end   = window_open_q && window_count_q == WindowLast;
  assign window_opens = escalated_q && !window_open_q && !window_closed_q && held != '0;
  assign window_start = (held & LateRequests) != '0 ? window_t'(2) : window_t'(1);

  always_comb begin
    seq_d            = seq_q;
    doomed_d         = doomed_q || abort_now;
    constrained_d    = constrained_q;
    escalated_d      = escalated_q;
    window_open_d    = window_open_q;
    window_closed_d  = window_closed_q;
    window_count_d   = window_count_q;
    aborts_d         = aborts_q;
    cause_d          = cause_q;
    code_d           = code_q;
    conflict_valid_d = conflict_valid_q;
    conflict_addr_d  = conflict_addr_q;

    if (window_opens) begin
      window_open_d  = 1'b1;
      window_count_d = window_start;
    end else if (window_end) begin
      window_open_d   = 1'b0;
      window_closed_d = 1'b1;
    end else if (window_open_q) begin
      window_count_d = window_count_q + window_t'(1);
    end

    if (abort_now) begin
      cause_d = abort_cause;
      code_d = (abort_cause == CAUSE_EXPLICIT) ? op_q.code : '0;
      conflict_valid_d = 1'b0;
      conflict_addr_d = '0;
      if (request_win && abort_cause == request_cause && request_addr_valid && (is_conflict(
              abort_cause
          ) || abort_cause == CAUSE_ECC)) begin
        conflict_valid_d = 1'b1;
        conflict_addr_d  = request_addr;
      end
      if (constrained_q && aborts_q != CountFull) begin
        aborts_d = aborts_q + count_t'(1);
      end
    end

    // The token goes back at the abort, so a doomed transaction is no longer
    // escalated and no conflict against it is held off
    if (abort_now || close) begin
      escalated_d     = 1'b0;
      window_open_d   = 1'b0;
      window_closed_d = 1'b0;
      window_count_d  = '0;
    end

    if (commit_wait_q && !commit_lost) begin
      aborts_d = '0;
    end

    if (commit_lost) begin
      cause_d          = CAUSE_TXS_PARITY;
      code_d           = '0;
      conflict_valid_d = 1'b0;
      conflict_addr_d  = '0;
      if (commit_constrained_q && aborts_q != CountFull) begin
        aborts_d = aborts_q + count_t'(1);
      end
    end

    if (close) begin
      doomed_d      = 1'b0;
      constrained_d = 1'b0;
    end

    if (start) begin
      seq_d         = seq_q + seq_t'(1);
      doomed_d      = 1'b0;
      constrained_d = op_q.constrained;
      escalated_d   = escalating;
    end
  end

  assign token_release_o = escalated_q && (abort_now || commit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q            <= 1'b0;
      op_q                 <= '0;
      commit_wait_q        <= 1'b0;
      commit_constrained_q <= 1'b0;
      depth_q              <= '0;
      suspended_q          <= 1'b0;
      doomed_q             <= 1'b0;
      constrained_q        <= 1'b0;
      escalated_q          <= 1'b0;
      window_open_q        <= 1'b0;
      window_closed_q      <= 1'b0;
      window_closed_late_q <= 1'b0;
      window_count_q       <= '0;
      seq_q                <= '0;
      aborts_q             <= '0;
      cause_q              <= CAUSE_NONE;
      code_q               <= '0;
      conflict_valid_q     <= 1'b0;
      conflict_addr_q      <= '0;
    end else begin
      pending_q            <= pending_d;
      commit_wait_q        <= commit_wait_d;
      commit_constrained_q <= commit && constrained_q;
      depth_q              <= depth_d;
      suspended_q          <= suspended_d;
      doomed_q             <= doomed_d;
      constrained_q        <= constrained_d;
      escalated_q          <= escalated_d;
      window_open_q        <= window_open_d;
      window_closed_q      <= window_closed_d;
      window_closed_late_q <= window_closed_q;
      window_count_q       <= window_count_d;
      seq_q                <= seq_d;
      aborts_q             <= aborts_d;
      cause_q              <= cause_d;
      code_q               <= code_d;
      conflict_valid_q     <= conflict_valid_d;
      conflict_addr_q      <= conflict_addr_d;
      if (op_accept_i) begin
        op_q <= op_i;
      end
    end
  end

  assign busy_o = pending_q;

  // A live transaction stops being live at this edge only when it aborts or
  // closes, so readers can register its liveness for the next cycle. The
  // flag is abort_now || close, written from the candidates and doomed_q so
  // that the cause choice stays off the port.
  assign live_end_o = candidate != '0 || own_abort
                      || (execute && active && (op_q.op == OP_TXABORT
                          || (op_q.op == OP_TXEND && depth_q == depth_t'(1)
                              && (doomed_q || store_empty_i))));

  always_comb begin
    state_o               = '0;
    state_o.active        = active;
    state_o.suspended     = suspended_q;
    state_o.doomed        = doomed_q;
    state_o.constrained   = constrained_q;
    state_o.escalated     = escalated_q;
    state_o.window_open   = window_open_q;
    state_o.window_closed = window_closed_q;
    state_o.depth         = depth_q;
    state_o.seq           = seq_q;
  end

  // ===========================================================================
  // Responses, notes and flashes
  // ===========================================================================

  retry_hint_e retry_d;
  tx_status_e  rsp_status;
  logic        rsp_valid_q;
  tx_rsp_t     rsp_q;
  logic        note_valid_q;
  abort_note_t note_q;
  logic        signature_q;
  logic        commit_q;
  logic        rollback_q;
  logic        committed_q;
  logic        wake_q;

  always_comb begin
    if (aborts_d == CountFull) begin
      retry_d = RETRY_TOKEN;
    end else if (is_conflict(cause_d)) begin
      retry_d = RETRY_NOW;
    end else begin
      retry_d = RETRY_NONE;
    end
  end

  assign rsp_status = !commit_wait_q ? status : commit_lost ? TX_ABORTED : TX_OK;

  // The commit answer leaves in the cycle after the flash, which is the
  // commit point
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      rsp_q        <= '0;
      note_valid_q <= 1'b0;
      note_q       <= '0;
      signature_q  <= 1'b0;
      commit_q     <= 1'b0;
      rollback_q   <= 1'b0;
      committed_q  <= 1'b0;
      wake_q       <= 1'b0;
    end else begin
      rsp_valid_q  <= respond || commit_wait_q;
      note_valid_q <= abort_now || commit_lost;
      signature_q  <= abort_now && request_win && abort_cause == request_cause && request_signature;
      commit_q     <= commit;
      rollback_q   <= abort_now;
      committed_q  <= commit_wait_q && !commit_lost;
      wake_q       <= window_end || (escalated_q && (abort_now || close));
      if (respond || commit_wait_q) begin
        rsp_q.thread         <= thread_t'(Thread);
        rsp_q.op             <= commit_wait_q ? OP_TXEND : op_q.op;
        rsp_q.status         <= rsp_status;
        rsp_q.depth          <= depth_d;
        rsp_q.cause          <= cause_d;
        rsp_q.code           <= code_d;
        rsp_q.conflict_valid <= conflict_valid_d;
        rsp_q.conflict_addr  <= {conflict_addr_d, {OffsetBits{1'b0}}};
        rsp_q.retry          <= retry_d;
      end
      if (abort_now || commit_lost) begin
        note_q.thread <= thread_t'(Thread);
        note_q.cause  <= commit_lost ? CAUSE_TXS_PARITY : abort_cause;
      end
    end
  end

  assign rsp_valid_o  = rsp_valid_q;
  assign rsp_o        = rsp_q;
  assign note_valid_o = note_valid_q;
  assign note_o       = note_q;
  assign signature_o  = signature_q;
  assign commit_o     = commit_q && !commit_lost;
  assign rollback_o   = rollback_q || commit_lost;
  assign committed_o  = committed_q;
  assign wake_o       = wake_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_one_flash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_q && rollback_q));

  a_accept_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_accept_i |-> !pending_q);

  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_q |-> !pending_q);

  a_response_needs_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) respond || commit_wait_q |-> pending_q);

  a_note_one_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) note_valid_q |-> doomed_q || !active);

  a_live_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_end_o == (abort_now || close));

  a_no_abort_when_doomed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) doomed_q |-> !abort_now);

  a_commit_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_q |-> $past(store_empty_i));

  a_commit_answers_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_o |=> rsp_valid_o && rsp_o.status == TX_OK && committed_o);

  a_lost_commit_aborts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_lost |=> rsp_valid_o && rsp_o.status == TX_ABORTED &&
      rsp_o.cause == CAUSE_TXS_PARITY && note_valid_o && !committed_o);

  a_commit_flash_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_q == commit_wait_q);

  if (Cfg.MaxDepth < (1 << DepthBits) - 1) begin : gen_depth_check
    a_depth_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) depth_q <= MaxDepth);
  end

  a_window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_count_q <= WindowLast);

  a_window_close_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_end && !abort_now && !close |=> window_closed_q && !window_open_q);

  a_escalated_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) escalated_q |-> active && !doomed_q);

  a_tx_op_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_accept_i |-> op_i.op != OP_ST);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
