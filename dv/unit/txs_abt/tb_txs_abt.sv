// =============================================================================
// tb_txs_abt.sv : Unit testbench of stv_tag, stv_txs and stv_abt
// =============================================================================

module tb_txs_abt;
  import stv_pkg::*;

  // 16 sets of 4 ways, so that a constrained transaction can reach 33 lines
  localparam stv_cfg_t Cfg = StvLayoutCfg;
  localparam int Sets = Cfg.Sets;
  localparam int Ways = Cfg.Ways;
  localparam int Lines = Sets * Ways;
  localparam int SetBits = $clog2(Sets);
  localparam int WayBits = $clog2(Ways);
  localparam int MaxDepth = Cfg.MaxDepth;
  localparam int Limit = Cfg.ConstrainedLines;
  localparam int Escalate = Cfg.EscalateAborts;
  localparam int Window = Cfg.RetryWindow;
  localparam int OpTimeout = 8;
  localparam int Sources = AbortSources;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                                 clk;
  logic                                                 rst_n;

  logic                                                 txop_valid;
  txop_req_t                                            txop;
  logic                                                 txop_ready;
  logic          [               Threads-1:0]           rsp_valid;
  tx_rsp_t       [               Threads-1:0]           rsp;
  logic          [               Threads-1:0]           note_valid;
  abort_note_t   [               Threads-1:0]           note;
  logic          [               Sources-1:0]           abort_valid;
  abort_req_t    [               Sources-1:0]           abort_req;
  logic          [               Threads-1:0]           txs_abort_valid;
  abort_req_t    [               Threads-1:0]           txs_abort;
  logic                                                 txs_parity_error;
  logic          [               Threads-1:0]           store_empty;
  thread_state_t [               Threads-1:0]           thread_state;
  logic          [               Threads-1:0]           thread_end;
  flash_t                                               flash;
  logic                                                 store_wake;
  logic                                                 token_valid;
  logic                                                 token_release;
  logic                                                 token_ready;
  logic                                                 token_grant;
  logic                                                 token_release_done;
  tm_event_t                                            tm_event;

  logic          [           LookupPorts-1:0]           lookup_valid;
  lookup_req_t   [           LookupPorts-1:0]           lookup_req;
  lookup_rsp_t   [           LookupPorts-1:0]           lookup_rsp;
  logic                                                 victim_valid;
  victim_req_t                                          victim;
  logic                                                 victim_ready;
  logic                                                 victim_rsp_valid;
  victim_rsp_t                                          victim_rsp;
  logic          [           UpdatePorts-1:0]           update_valid;
  line_update_t  [           UpdatePorts-1:0]           update;
  set_t          [           LookupPorts-1:0]           state_set;
  line_state_t   [           LookupPorts-1:0][Ways-1:0] state_word;
  logic          [           LookupPorts-1:0]           state_error;
  set_t                                                 victim_set;
  line_state_t   [                  Ways-1:0]           victim_state;
  sdb_slot_t     [Cfg.StoreBufferEntries-1:0]           sdb_slot;
  logic                                                 kill_valid;
  set_t                                                 kill_set;
  way_t                                                 kill_way;
  set_t                                                 scrub_set;
  way_t                                                 scrub_way;
  line_state_t                                          scrub_state;
  logic          [           UpdatePorts-1:0]           sig_insert_valid;
  sig_insert_t   [           UpdatePorts-1:0]           sig_insert;
  logic                                                 inject_valid;
  inject_cmd_t                                          inject;
  logic                                                 tag_inject_done;
  logic                                                 txs_inject_done;
  logic                                                 tag_err_valid;
  err_event_t                                           tag_err;
  logic                                                 txs_err_valid;
  err_event_t                                           txs_err;
  logic                                                 locate_valid;
  set_t                                                 locate_set;
  way_t                                                 locate_way;
  logic                                                 locate_ready;
  logic                                                 locate_rsp_valid;
  line_addr_t                                           locate_addr;
  logic                                                 locate_tag_error;
  logic                                                 flush_valid;
  set_t                                                 flush_set;
  way_t                                                 flush_way;

  stv_tag #(
      .Cfg(Cfg)
  ) u_tag (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .lookup_valid_i    (lookup_valid),
      .lookup_req_i      (lookup_req),
      .lookup_rsp_o      (lookup_rsp),
      .victim_valid_i    (victim_valid),
      .victim_i          (victim),
      .victim_ready_o    (victim_ready),
      .victim_rsp_valid_o(victim_rsp_valid),
      .victim_rsp_o      (victim_rsp),
      .update_valid_i    (update_valid),
      .update_i          (update),
      .flash_i           (flash),
      .state_set_o       (state_set),
      .state_i           (state_word),
      .state_error_i     (state_error),
      .victim_set_o      (victim_set),
      .victim_state_i    (victim_state),
      .sdb_slot_i        (sdb_slot),
      .locate_valid_i    (locate_valid),
      .locate_set_i      (locate_set),
      .locate_way_i      (locate_way),
      .locate_ready_o    (locate_ready),
      .locate_rsp_valid_o(locate_rsp_valid),
      .locate_addr_o     (locate_addr),
      .locate_tag_error_o(locate_tag_error),
      .kill_valid_o      (kill_valid),
      .kill_set_o        (kill_set),
      .kill_way_o        (kill_way),
      .inject_valid_i    (inject_valid),
      .inject_i          (inject),
      .inject_done_o     (tag_inject_done),
      .err_valid_o       (tag_err_valid),
      .err_o             (tag_err)
  );

  stv_txs #(
      .Cfg(Cfg)
  ) u_txs (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .update_valid_i    (update_valid),
      .update_i          (update),
      .kill_valid_i      (kill_valid),
      .kill_set_i        (kill_set),
      .kill_way_i        (kill_way),
      .state_set_i       (state_set),
      .state_o           (state_word),
      .state_error_o     (state_error),
      .victim_set_i      (victim_set),
      .victim_state_o    (victim_state),
      .scrub_set_i       (scrub_set),
      .scrub_way_i       (scrub_way),
      .scrub_state_o     (scrub_state),
      .sig_insert_valid_o(sig_insert_valid),
      .sig_insert_o      (sig_insert),
      .flash_i           (flash),
      .copy_keep_i       ('0),
      .thread_state_i    (thread_state),
      .abort_valid_o     (txs_abort_valid),
      .abort_o           (txs_abort),
      .parity_error_o    (txs_parity_error),
      .flush_valid_o     (flush_valid),
      .flush_set_o       (flush_set),
      .flush_way_o       (flush_way),
      .locate_valid_o    (locate_valid),
      .locate_set_o      (locate_set),
      .locate_way_o      (locate_way),
      .locate_ready_i    (locate_ready),
      .locate_rsp_valid_i(locate_rsp_valid),
      .locate_addr_i     (locate_addr),
      .locate_tag_error_i(locate_tag_error),
      .inject_valid_i    (inject_valid),
      .inject_i          (inject),
      .inject_done_o     (txs_inject_done),
      .err_valid_o       (txs_err_valid),
      .err_o             (txs_err)
  );

  stv_abt #(
      .Cfg(Cfg)
  ) u_abt (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .txop_valid_i        (txop_valid),
      .txop_i              (txop),
      .txop_ready_o        (txop_ready),
      .tx_rsp_valid_o      (rsp_valid),
      .tx_rsp_o            (rsp),
      .abort_note_valid_o  (note_valid),
      .abort_note_o        (note),
      .abort_valid_i       (abort_valid),
      .abort_i             (abort_req),
      .txs_abort_valid_i   (txs_abort_valid),
      .txs_abort_i         (txs_abort),
      .txs_parity_error_i  (txs_parity_error),
      .store_empty_i       (store_empty),
      .thread_state_o      (thread_state),
      .thread_end_o        (thread_end),
      .flash_o             (flash),
      .store_wake_o        (store_wake),
      .token_valid_o       (token_valid),
      .token_release_o     (token_release),
      .token_ready_i       (token_ready),
      .token_grant_i       (token_grant),
      .token_release_done_i(token_release_done),
      .tm_event_o          (tm_event)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  typedef struct {
    bit         valid;
    bit         dirty;
    bit         excl;
    bit         error;
    bit [1:0]   rd;
    bit [1:0]   wr;
    line_addr_t addr;
  } model_line_t;

  typedef struct {
    int         depth;
    bit         suspended;
    bit         doomed;
    bit         constrained;
    bit         escalated;
    bit [7:0]   seq;
    int         aborts;
    int         cause;
    bit [7:0]   code;
    bit         conflict_valid;
    line_addr_t conflict_addr;
    bit         window_opened;
    longint     window_at;
    longint     window_seen;
    bit         pending;
    txop_req_t  op;
    longint     pending_since;
    bit         commit_answer;
    int         lines;
    bit         token_asked;
  } model_thread_t;

  model_line_t                                lines               [  Lines];
  bit                                         snoop_entry_bad     [  Lines];
  model_thread_t                              threads             [Threads];

  longint                                     cycle;
  int                                         errors;
  int                                         checks;
  string                                      phase;

  // Inputs of the previous cycle, for the decision made in it
  logic          [               Sources-1:0] prev_abort_valid;
  abort_req_t    [               Sources-1:0] prev_abort_req;
  logic          [               Threads-1:0] prev_txs_valid;
  abort_req_t    [               Threads-1:0] prev_txs;
  logic          [               Threads-1:0] prev_store_empty;
  logic                                       prev_token_grant;
  logic          [           LookupPorts-1:0] prev_lookup_valid;
  lookup_req_t   [           LookupPorts-1:0] prev_lookup_req;
  logic                                       prev_victim_accept;
  logic                                       prev_victim_lost;
  logic                                       choice_victim_lost;
  victim_req_t                                prev_victim;
  sdb_slot_t     [Cfg.StoreBufferEntries-1:0] prev_sdb_slot;
  logic                                       prev_store_push;
  line_update_t                               prev_store;
  // The victim request two cycles back, answered in this cycle
  logic                                       choice_victim_accept;
  victim_req_t                                choice_victim;
  sdb_slot_t     [Cfg.StoreBufferEntries-1:0] choice_sdb_slot;
  logic                                       choice_store_push;
  line_update_t                               choice_store;
  err_event_t                                 last_txs_err;
  logic          [               Threads-1:0] expect_capacity;
  logic          [               Threads-1:0] expect_parity;
  logic          [               Threads-1:0] expect_ecc;
  int                                         seal_line;
  longint                                     seal_at;
  int                                         kills;
  bit                                         inject_taken;
  int                                         count_commits;
  int                                         count_aborts        [     16];
  int                                         count_held;
  int                                         count_escalated;
  logic          [               Threads-1:0] release_due;
  int                                         tag_errors_expected;
  int                                         tag_events;
  int                                         txs_events;
  int                                         sig_inserts;
  int                                         random_stores;
  int                                         random_upgrades;
  int                                         wakes;
  int                                         acquired;
  logic                                       check_lookups;
  int                                         prev_scrub_line;
  logic          [           UpdatePorts-1:0] prev_insert_valid;
  sig_insert_t   [           UpdatePorts-1:0] prev_insert;

  function automatic int line_of(set_t set, way_t way);
    return int'(set[SetBits-1:0]) * Ways + int'(way[WayBits-1:0]);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR [%s] cycle %0d: %s", phase, cycle, what);
    end
  endtask

  task automatic expect_eq(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      fail($sformatf("%s is %0d, expected %0d", what, got, want));
    end
  endtask

  // ===========================================================================
  // Reference rules
  // ===========================================================================

  function automatic bit is_conflict(int cause);
    return cause == CAUSE_CONFLICT_EXT || cause == CAUSE_CONFLICT_SIB ||
        cause == CAUSE_CONFLICT_SELF;
  endfunction

  function automatic retry_hint_e retry_of(int t);
    if (threads[t].aborts >= Escalate) return RETRY_TOKEN;
    if (is_conflict(threads[t].cause)) return RETRY_NOW;
    return RETRY_NONE;
  endfunction

  // The window holds the decisions of exactly Window cycles from that of the
  // opening conflict. A snoop request reaches stv_abt a cycle after its
  // decision.
  function automatic bit window_closed(int t, longint at);
    return threads[t].window_opened && at >= threads[t].window_at + Window;
  endfunction

  function automatic longint decided_at(int source, longint at);
    return source == AbortSnp ? at - 1 : at;
  endfunction

  // Line updates, applied at the edge that ends their cycle
  function automatic model_line_t apply_update(model_line_t line, line_update_t upd);
    model_line_t next = line;
    case (upd.kind)
      UPD_SET_READ: next.rd = line.rd | upd.rd;
      // A store hit its line, so its write keeps the line valid even when
      // the word has since failed and been taken as invalid. An UPGRADE
      // gives no exclusive bit to a line taken as invalid.
      UPD_SET_WRITE: begin
        next.valid = 1;
        next.dirty = 1;
        next.wr = line.wr | upd.wr;
      end
      UPD_CLEAN: next.dirty = 0;
      UPD_DOWNGRADE: begin
        next.excl  = 0;
        next.dirty = 0;
      end
      UPD_INVALIDATE: begin
        next = '{default: 0};
      end
      UPD_INSTALL: begin
        next.valid = 1;
        next.excl = upd.excl;
        next.dirty = upd.dirty;
        next.rd = upd.rd;
        next.wr = upd.wr;
        next.error = 0;
        next.addr = upd.addr;
      end
      UPD_UPGRADE: next.excl = line.valid || line.excl;
      default: ;
    endcase
    return next;
  endfunction

  // ===========================================================================
  // Decision of one cycle for one thread
  // ===========================================================================

  // Called at the end of cycle c with the inputs of cycle c-1. The latency of
  // a TX operation is free, so the cycle in which it took effect is taken from
  // its answer (the cycle before the response, or before the commit answer),
  // and the model only checks that it did not wait without a reason.
  task automatic decide(int t, bit executed, output bit aborted, output int abort_cause,
                        output bit committed, output bit responded, output tx_rsp_t answer);
    model_thread_t th = threads[t];
    bit active = th.depth != 0;
    int best = 0;
    bit best_valid = 0;
    bit best_addr_valid = 0;
    line_addr_t best_addr = '0;
    bit any_held = 0;
    longint held_at = 0;
    int own = 0;
    bit doomed_now;
    bit close = 0;
    tx_status_e status;

    aborted = 0;
    abort_cause = 0;
    committed = 0;
    responded = 0;
    answer = '0;

    for (int s = 0; s < Sources + Threads; s++) begin
      abort_req_t r;
      bit v;
      if (s < Sources) begin
        v = prev_abort_valid[s];
        r = prev_abort_req[s];
      end else begin
        v = prev_txs_valid[s-Sources];
        r = prev_txs[s-Sources];
      end
      if (!v || int'(r.thread) != t || r.cause == CAUSE_NONE) continue;
      if (!active || th.doomed || r.seq != th.seq) continue;
      if (th.escalated && !window_closed(
              t, decided_at(s, cycle - 1)
          ) && (r.cause == CAUSE_CONFLICT_EXT || r.cause == CAUSE_CONFLICT_SIB)) begin
        if (!any_held || decided_at(s, cycle - 1) < held_at) held_at = decided_at(s, cycle - 1);
        any_held = 1;
        continue;
      end
      if (!best_valid || int'(r.cause) < best) begin
        best = int'(r.cause);
        best_valid = 1;
        best_addr_valid = r.addr_valid;
        best_addr = r.addr;
      end
    end

    if (executed && !th.pending) begin
      fail($sformatf("thread %0d answered with no operation in progress", t));
      executed = 0;
    end

    if (executed && active && !th.doomed) begin
      if (th.op.op == OP_TXABORT) own = CAUSE_EXPLICIT;
      if (th.op.op == OP_TXBEGIN && th.depth == MaxDepth) own = CAUSE_NEST_OVERFLOW;
    end

    if (best_valid || own != 0) begin
      aborted = 1;
      abort_cause = (best_valid && (own == 0 || best < own)) ? best : own;
      th.doomed = 1;
      th.cause = abort_cause;
      th.code = (abort_cause == CAUSE_EXPLICIT) ? th.op.code : 8'd0;
      th.conflict_valid = 0;
      th.conflict_addr = '0;
      if (abort_cause == best && best_valid && best_addr_valid && (is_conflict(
              abort_cause
          ) || abort_cause == CAUSE_ECC)) begin
        th.conflict_valid = 1;
        th.conflict_addr  = best_addr;
      end
      if (th.constrained && th.aborts < Escalate) th.aborts++;
      if (th.escalated) release_due[t] = 1;
      th.escalated = 0;
      th.window_opened = 0;
      count_aborts[abort_cause]++;
    end else if (any_held && !th.window_opened) begin
      count_held++;
      th.window_opened = 1;
      th.window_at = held_at;
      th.window_seen = cycle - 1;
    end

    doomed_now = th.doomed;
    status = doomed_now ? TX_ABORTED : TX_OK;

    if (executed) begin
      responded = 1;
      case (th.op.op)
        OP_TXBEGIN: begin
          if (!active) begin
            if (th.op.constrained && th.aborts >= Escalate) begin
              if (!prev_token_grant) fail($sformatf("thread %0d escalated without a grant", t));
              th.escalated = 1;
              count_escalated++;
            end
            th.depth = 1;
            th.seq = th.seq + 1;
            th.constrained = th.op.constrained;
            th.doomed = 0;
            th.lines = 0;
            th.window_opened = 0;
            status = TX_OK;
          end else if (th.depth < MaxDepth) begin
            th.depth++;
          end
        end
        OP_TXEND: begin
          if (!active) begin
            status = TX_OK;
          end else if (th.depth > 1) begin
            th.depth--;
          end else if (doomed_now) begin
            close = 1;
          end else begin
            if (!prev_store_empty[t]) fail($sformatf("thread %0d committed with stores", t));
            committed = 1;
            count_commits++;
            responded = 0;
            close = 1;
            th.aborts = 0;
            if (th.escalated) release_due[t] = 1;
          end
        end
        OP_TXABORT: begin
          close  = active;
          status = active ? TX_ABORTED : TX_OK;
        end
        OP_TXSUSPEND: if (active) th.suspended = 1;
        OP_TXRESUME: th.suspended = 0;
        default: ;
      endcase
      if (close) begin
        th.depth = 0;
        th.suspended = 0;
        th.doomed = 0;
        th.constrained = 0;
        th.escalated = 0;
        th.window_opened = 0;
      end
      answer.thread = thread_t'(t);
      answer.op = th.op.op;
      answer.status = status;
      answer.depth = depth_t'(th.depth);
      answer.cause = abort_cause_e'(th.cause);
      answer.code = th.code;
      answer.conflict_valid = th.conflict_valid;
      answer.conflict_addr = {th.conflict_addr, 6'b0};
      threads[t] = th;
      answer.retry = retry_of(t);
      th = threads[t];
      th.pending = committed;
      th.commit_answer = committed;
    end

    threads[t] = th;
  endtask

  // ===========================================================================
  // Per-cycle check
  // ===========================================================================

  task automatic check_cycle();
    bit      aborted      [Threads];
    int      cause        [Threads];
    bit      committed    [Threads];
    bit      responded    [Threads];
    tx_rsp_t answer       [Threads];
    bit      commit_answer[Threads];

    // Decisions of the previous cycle against this cycle's registered outputs
    for (int t = 0; t < Threads; t++) begin
      bit executed;
      commit_answer[t] = threads[t].commit_answer;
      executed = (rsp_valid[t] && !commit_answer[t]) || flash.commit[t];
      if (commit_answer[t]) begin
        threads[t].commit_answer = 0;
        threads[t].pending = 0;
      end
      decide(t, executed, aborted[t], cause[t], committed[t], responded[t], answer[t]);

      expect_eq($sformatf("note[%0d]", t), note_valid[t], aborted[t]);
      if (note_valid[t] && aborted[t])
        expect_eq($sformatf("note cause[%0d]", t), note[t].cause, cause[t]);
      expect_eq($sformatf("rollback[%0d]", t), flash.rollback[t], aborted[t]);
      expect_eq($sformatf("commit[%0d]", t), flash.commit[t], committed[t]);
      expect_eq($sformatf("commit event[%0d]", t), tm_event.commit[t], commit_answer[t]);

      if (commit_answer[t]) begin
        checks++;
        if (!rsp_valid[t] || rsp[t].status != TX_OK || rsp[t].op != OP_TXEND ||
            rsp[t].depth != 0) begin
          fail($sformatf("thread %0d commit answer missing or wrong", t));
        end
      end else if (responded[t]) begin
        checks++;
        if (rsp[t] != answer[t]) begin
          fail($sformatf("thread %0d answer %p, expected %p", t, rsp[t], answer[t]));
        end
      end

      // An operation may wait only for the store drain or for the token
      if (threads[t].pending && !threads[t].commit_answer) begin
        bit may_wait;
        may_wait = (threads[t].op.op == OP_TXEND && threads[t].depth == 1 &&
                    !threads[t].doomed && !store_empty[t]) ||
            (threads[t].op.op == OP_TXBEGIN && threads[t].depth == 0 &&
             threads[t].op.constrained && threads[t].aborts >= Escalate);
        if (may_wait) begin
          threads[t].pending_since = cycle;
        end else if (cycle - threads[t].pending_since > OpTimeout) begin
          fail($sformatf("thread %0d operation %s not answered", t, threads[t].op.op.name()));
          threads[t].pending = 0;
        end
      end
    end

    // Thread state after the decision
    for (int t = 0; t < Threads; t++) begin
      expect_eq($sformatf("active[%0d]", t), thread_state[t].active, threads[t].depth != 0);
      expect_eq($sformatf("depth[%0d]", t), thread_state[t].depth, threads[t].depth);
      expect_eq($sformatf("suspended[%0d]", t), thread_state[t].suspended, threads[t].suspended);
      expect_eq($sformatf("doomed[%0d]", t), thread_state[t].doomed, threads[t].doomed);
      expect_eq($sformatf("constrained[%0d]", t), thread_state[t].constrained,
                threads[t].constrained);
      expect_eq($sformatf("escalated[%0d]", t), thread_state[t].escalated, threads[t].escalated);
      expect_eq($sformatf("seq[%0d]", t), thread_state[t].seq, threads[t].seq);
      expect_eq($sformatf("window_open[%0d]", t), thread_state[t].window_open,
                threads[t].window_opened && !window_closed(t, cycle
                ) && cycle > threads[t].window_seen);
      expect_eq($sformatf("window_closed[%0d]", t), thread_state[t].window_closed, window_closed(
                t, cycle));
    end

    // The internal capacity and parity requests of stv_txs
    for (int t = 0; t < Threads; t++) begin
      bit want;
      want = expect_capacity[t] || expect_parity[t] || expect_ecc[t];
      expect_eq($sformatf("txs abort[%0d]", t), txs_abort_valid[t], want);
      if (txs_abort_valid[t] && want) begin
        expect_eq($sformatf("txs cause[%0d]", t), txs_abort[t].cause,
                  expect_parity[t] ? CAUSE_TXS_PARITY : expect_ecc[t] ? CAUSE_ECC : CAUSE_CAPACITY);
      end
    end
    expect_parity = '0;
    expect_ecc = '0;

    // Escalation token releases
    for (int t = 0; t < Threads; t++) begin
      if (release_due[t] && token_valid && token_release) release_due[t] = 0;
    end
    if (store_wake) wakes++;
    if (tm_event.token_acquired) acquired++;

    // A word that fails parity reads as marked from the cycle after its write
    if (seal_line >= 0 && cycle == seal_at) lines[seal_line].error = 1;

    // Line state seen by the scrub read port, a cycle after its line
    begin
      int index = prev_scrub_line;
      checks++;
      if (scrub_state.valid != lines[index].valid || scrub_state.dirty != lines[index].dirty ||
          scrub_state.excl != lines[index].excl || scrub_state.error != lines[index].error ||
          scrub_state.rd != lines[index].rd || scrub_state.wr != lines[index].wr) begin
        fail($sformatf("line %0d state %p, expected %p", index, scrub_state, lines[index]));
      end
    end

    // The next edge keeps the mark, and clears dirty and exclusive of a word
    // taken as invalid
    if (seal_line >= 0 && cycle == seal_at) begin
      if (!lines[seal_line].valid) begin
        lines[seal_line].dirty = 0;
        lines[seal_line].excl  = 0;
      end
      seal_line = -1;
    end

    // Lookups issued in the previous cycle
    if (check_lookups) begin
      for (int port = 0; port < LookupPorts; port++) begin
        if (prev_lookup_valid[port]) check_lookup(port, prev_lookup_req[port].addr);
      end
    end
    if (choice_victim_accept) check_victim();
    if (choice_victim_lost && victim_rsp_valid) fail("victim answered beside a snoop lookup");

    // Capacity count of this cycle's updates
    for (int t = 0; t < Threads; t++) begin
      int added = 0;
      int first_line = -1;
      expect_capacity[t] = 0;
      for (int port = 0; port < UpdatePorts; port++) begin
        int index;
        bit sets;
        if (!update_valid[port]) continue;
        index = line_of(update[port].set, update[port].way);
        case (update[port].kind)
          UPD_SET_READ: sets = update[port].rd[t];
          UPD_SET_WRITE: sets = update[port].wr[t];
          UPD_INSTALL: sets = update[port].rd[t] || update[port].wr[t];
          default: sets = 0;
        endcase
        if (sets && (update[port].kind == UPD_INSTALL ||
                     !(lines[index].rd[t] || lines[index].wr[t])) && index != first_line) begin
          added++;
          if (first_line < 0) first_line = index;
        end
      end
      if (threads[t].depth != 0 && threads[t].constrained && !threads[t].doomed) begin
        if (threads[t].lines <= Limit && threads[t].lines + added > Limit) begin
          expect_capacity[t] = 1;
        end
        threads[t].lines += added;
      end
      if (threads[t].depth == 0) threads[t].lines = 0;
    end

    // An invalidation takes the R bits of its line to the signatures, and the
    // insert leaves stv_txs in the next cycle. A transaction that has ended,
    // doomed or closed, gets no insert.
    for (int port = 0; port < UpdatePorts; port++) begin
      expect_eq($sformatf("sig insert[%0d]", port), sig_insert_valid[port],
                prev_insert_valid[port]);
      if (prev_insert_valid[port] && sig_insert_valid[port]) begin
        sig_inserts++;
        expect_eq($sformatf("sig insert threads[%0d]", port), sig_insert[port].thread,
                  prev_insert[port].thread);
        expect_eq($sformatf("sig insert addr[%0d]", port), sig_insert[port].addr,
                  prev_insert[port].addr);
      end
    end
    for (int port = 0; port < UpdatePorts; port++) begin
      int index = line_of(update[port].set, update[port].way);
      logic [Threads-1:0] readers;
      for (int t = 0; t < Threads; t++) begin
        readers[t] = lines[index].rd[t] && threads[t].depth != 0 && !threads[t].doomed;
      end
      prev_insert_valid[port] = update_valid[port] && update[port].kind == UPD_INVALIDATE &&
          readers != 0;
      prev_insert[port].thread = readers;
      prev_insert[port].addr = update[port].addr;
    end

    // Updates of this cycle, a tag kill, then this cycle's flashes
    for (int port = 0; port < UpdatePorts; port++) begin
      if (update_valid[port]) begin
        int index = line_of(update[port].set, update[port].way);
        lines[index] = apply_update(lines[index], update[port]);
      end
    end
    // An install of the killed line in the kill cycle keeps its new line
    if (kill_valid) begin
      int index = line_of(kill_set, kill_way);
      kills++;
      if (!(update_valid[UpdateMshr] && update[UpdateMshr].kind == UPD_INSTALL &&
            line_of(update[UpdateMshr].set, update[UpdateMshr].way) == index)) begin
        for (int t = 0; t < Threads; t++) begin
          expect_ecc[t] = lines[index].valid && (lines[index].rd[t] || lines[index].wr[t]);
        end
        lines[index] = '{default: 0};
      end
    end
    foreach (lines[index]) begin
      for (int t = 0; t < Threads; t++) begin
        if (flash.rollback[t] && lines[index].wr[t] && !lines[index].error) begin
          lines[index] = '{default: 0};
        end
        if (flash.rollback[t] || flash.commit[t]) begin
          lines[index].rd[t] = 0;
          lines[index].wr[t] = 0;
        end
      end
    end

    // Operation acceptance of this cycle
    if (txop_valid) begin
      int t = int'(txop.thread);
      expect_eq("txop_ready", txop_ready, !threads[t].pending);
      if (txop_ready) begin
        threads[t].pending = 1;
        threads[t].op = txop;
        threads[t].pending_since = cycle;
      end
    end

    // Inputs of this cycle for the next decision
    prev_abort_valid   = abort_valid;
    prev_abort_req     = abort_req;
    prev_txs_valid     = txs_abort_valid;
    prev_txs           = txs_abort;
    prev_store_empty   = store_empty;
    prev_token_grant   = token_grant;
    prev_lookup_valid  = lookup_valid;
    prev_lookup_req    = lookup_req;
    choice_victim_accept = prev_victim_accept;
    choice_victim_lost   = prev_victim_lost;
    choice_victim        = prev_victim;
    choice_sdb_slot      = prev_sdb_slot;
    choice_store_push    = prev_store_push;
    choice_store         = prev_store;
    // A request taken beside a snoop lookup gets no answer
    prev_victim_accept = victim_valid && victim_ready && !lookup_valid[LookupSnp];
    prev_victim_lost   = victim_valid && victim_ready && lookup_valid[LookupSnp];
    prev_victim        = victim;
    prev_sdb_slot      = sdb_slot;
    prev_store_push    = update_valid[UpdateSt] && update[UpdateSt].kind == UPD_SET_WRITE;
    prev_store         = update[UpdateSt];
    prev_scrub_line    = line_of(scrub_set, scrub_way);
    if (tag_inject_done || txs_inject_done) inject_taken = 1;
    if (tag_err_valid) tag_events++;
    if (txs_err_valid) begin
      txs_events++;
      last_txs_err = txs_err;
    end
  endtask

  task automatic check_lookup(int port, line_addr_t addr);
    int set = int'(addr[SetBits-1:0]);
    int found = -1;
    for (int way = 0; way < Ways; way++) begin
      if (lines[set*Ways+way].valid && lines[set*Ways+way].addr == addr) found = way;
    end
    checks++;
    if (lookup_rsp[port].tag_error) begin
      if (tag_errors_expected == 0) fail($sformatf("lookup %0d unexpected tag_error", port));
      return;
    end
    if (lookup_rsp[port].hit != (found >= 0)) begin
      fail($sformatf(
           "lookup %0d of %h hit %0d, expected %0d", port, addr, lookup_rsp[port].hit, found >= 0));
    end else if (found >= 0) begin
      model_line_t line = lines[set*Ways+found];
      if (int'(lookup_rsp[port].way) != found || lookup_rsp[port].state.rd != line.rd ||
          lookup_rsp[port].state.wr != line.wr || lookup_rsp[port].state.dirty != line.dirty ||
          lookup_rsp[port].state.excl != line.excl) begin
        fail($sformatf(
             "lookup %0d of %h answered %p, expected way %0d %p",
             port,
             addr,
             lookup_rsp[port],
             found,
             line
             ));
      end
    end
  endtask

  // The victim comes from the best class that has an unblocked way. A forced
  // request is answered for its own way when that way is not blocked.
  function automatic int victim_class(model_line_t line);
    if (!line.valid) return 0;
    if (line.rd == 0 && line.wr == 0) return 1;
    if (line.wr == 0) return 2;
    return 3;
  endfunction

  task automatic check_victim();
    int set = int'(choice_victim.set[SetBits-1:0]);
    int best = 4;
    bit blocked[Ways];
    for (int way = 0; way < Ways; way++) begin
      blocked[way] = 0;
      foreach (choice_sdb_slot[slot]) begin
        if (choice_sdb_slot[slot].valid && int'(choice_sdb_slot[slot].set) == set &&
            int'(choice_sdb_slot[slot].way) == way) begin
          blocked[way] = 1;
        end
      end
      // A store performed in the acceptance cycle has its slot from the next
      if (choice_store_push && int'(choice_store.set) == set &&
          int'(choice_store.way) == way) begin
        blocked[way] = 1;
      end
      if (choice_victim.held[way]) blocked[way] = 1;
      // A valid line whose snoop copy entry fails parity is passed over
      if (lines[set*Ways+way].valid && snoop_entry_bad[set*Ways+way]) blocked[way] = 1;
      if (choice_victim.forced && way != int'(choice_victim.way)) continue;
      if (!blocked[way] && victim_class(lines[set*Ways+way]) < best) begin
        best = victim_class(lines[set*Ways+way]);
      end
    end
    checks++;
    if (best == 4) begin
      if (victim_rsp_valid) fail("victim chosen in a set with every way blocked");
    end else if (!victim_rsp_valid) begin
      fail($sformatf("no victim in set %0d", set));
    end else begin
      int way = int'(victim_rsp.way);
      if (blocked[way]) fail($sformatf("victim way %0d is blocked", way));
      if (choice_victim.forced && way != int'(choice_victim.way)) begin
        fail($sformatf("forced victim way %0d, expected %0d", way, choice_victim.way));
      end
      if (victim_class(lines[set*Ways+way]) != best) begin
        fail($sformatf(
             "victim way %0d of class %0d, best class %0d",
             way,
             victim_class(
                 lines[set*Ways+way]
             ),
             best
             ));
      end
      if (victim_rsp.state.valid != lines[set*Ways+way].valid ||
          victim_rsp.state.rd != lines[set*Ways+way].rd ||
          victim_rsp.state.wr != lines[set*Ways+way].wr ||
          victim_rsp.state.dirty != lines[set*Ways+way].dirty) begin
        fail($sformatf(
             "victim way %0d state %p, expected %p", way, victim_rsp.state, lines[set*Ways+way]));
      end
      if (lines[set*Ways+way].valid && victim_rsp.addr != lines[set*Ways+way].addr) begin
        fail($sformatf("victim address %h, expected %h", victim_rsp.addr, lines[set*Ways+way].addr
             ));
      end
    end
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  // Fabric side of the token: ready at once, grant and release answer later
  int grant_delay;
  int release_delay;
  bit grant_waiting;
  bit release_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_grant        <= 0;
      token_release_done <= 0;
      grant_waiting      <= 0;
      release_waiting    <= 0;
      grant_delay        <= 0;
      release_delay      <= 0;
    end else begin
      token_grant        <= 0;
      token_release_done <= 0;
      if (token_valid && token_ready) begin
        if (token_release) begin
          release_waiting <= 1;
          release_delay   <= $urandom_range(0, 4);
        end else begin
          grant_waiting <= 1;
          grant_delay   <= $urandom_range(0, 6);
        end
      end
      if (grant_waiting) begin
        if (grant_delay == 0) begin
          token_grant   <= 1;
          grant_waiting <= 0;
        end else begin
          grant_delay <= grant_delay - 1;
        end
      end
      if (release_waiting) begin
        if (release_delay == 0) begin
          token_release_done <= 1;
          release_waiting    <= 0;
        end else begin
          release_delay <= release_delay - 1;
        end
      end
    end
  end

  // Every cycle out of reset is checked in the middle of the cycle, after the
  // stimulus of the cycle has settled
  always @(negedge clk) begin
    if (rst_n) check_cycle();
  end

  task automatic clear_inputs();
    txop_valid   = 0;
    txop         = '0;
    abort_valid  = '0;
    abort_req    = '0;
    update_valid = '0;
    update       = '0;
    lookup_valid = '0;
    lookup_req   = '0;
    victim_valid = 0;
    victim       = '0;
  endtask

  // One clock: inputs already set for this cycle are checked at the falling
  // edge, then the pulses are cleared after the rising edge
  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    clear_inputs();
    if (inject_taken) inject_valid = 0;
    inject_taken = 0;
    scrub_set = set_t'((cycle / Ways) % Sets);
    scrub_way = way_t'(cycle % Ways);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  task automatic op(int t, store_op_e code, bit constrained = 0, bit [7:0] abort_code = 0);
    txop_valid = 1;
    txop.thread = thread_t'(t);
    txop.op = code;
    txop.constrained = constrained;
    txop.code = abort_code;
  endtask

  // Present an operation and wait for its answer
  task automatic run_op(int t, store_op_e code, bit constrained = 0, bit [7:0] abort_code = 0);
    int waited = 0;
    while (threads[t].pending) step();
    op(t, code, constrained, abort_code);
    step();
    while (threads[t].pending && waited < 5000) begin
      step();
      waited++;
    end
    if (threads[t].pending) begin
      fail($sformatf("thread %0d operation %s never answered", t, code.name()));
      threads[t].pending = 0;
    end
  endtask

  task automatic request_abort(int source, int t, abort_cause_e cause, bit stale = 0,
                               line_addr_t addr = '0, bit addr_valid = 0, bit signature = 0);
    abort_valid[source] = 1;
    abort_req[source].thread = thread_t'(t);
    abort_req[source].seq = stale ? threads[t].seq - 8'd1 : threads[t].seq;
    abort_req[source].cause = cause;
    abort_req[source].signature = signature;
    abort_req[source].addr_valid = addr_valid;
    abort_req[source].addr = addr;
  endtask

  function automatic line_addr_t addr_for(int set, int tag);
    return line_addr_t'((tag << SetBits) | set);
  endfunction

  task automatic install(int set, int way, line_addr_t addr, bit excl = 1, bit [1:0] rd = 0,
                         bit [1:0] wr = 0);
    update_valid[UpdateMshr] = 1;
    update[UpdateMshr].kind = UPD_INSTALL;
    update[UpdateMshr].set = set_t'(set);
    update[UpdateMshr].way = way_t'(way);
    update[UpdateMshr].addr = addr;
    update[UpdateMshr].excl = excl;
    update[UpdateMshr].dirty = wr != 0;
    update[UpdateMshr].rd = rd;
    update[UpdateMshr].wr = wr;
  endtask

  task automatic set_bits(int port, line_update_e kind, int index, bit [1:0] rd, bit [1:0] wr);
    update_valid[port] = 1;
    update[port].kind = kind;
    update[port].set = set_t'(index / Ways);
    update[port].way = way_t'(index % Ways);
    update[port].rd = rd;
    update[port].wr = wr;
  endtask

  task automatic fill_cache();
    for (int index = 0; index < Lines; index++) begin
      install(index / Ways, index % Ways, addr_for(index / Ways, 100 + index), 1);
      step();
    end
  endtask

  task automatic close_thread(int t);
    while (threads[t].depth != 0) begin
      if (threads[t].doomed || threads[t].depth > 1) run_op(t, OP_TXEND);
      else run_op(t, OP_TXABORT, 0, 8'h5A);
    end
  endtask

  `include "tb_txs_abt_tests.svh"

endmodule
