// =============================================================================
// stv_abt_formal.sv : Commit atomicity harness for stv_abt and stv_txs
// =============================================================================

module stv_abt_formal
  import stv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Free inputs of the sequencer
    input logic                          txop_valid_i,
    input txop_req_t                     txop_i,
    input logic       [AbortSources-1:0] abort_valid_i,
    input abort_req_t [AbortSources-1:0] abort_i,
    input logic       [     Threads-1:0] store_empty_i,
    input logic                          token_ready_i,
    input logic                          token_grant_i,
    input logic                          token_release_done_i,

    // Free line updates and tag kills
    input logic         [UpdatePorts-1:0] update_valid_i,
    input line_update_t [UpdatePorts-1:0] update_i,
    input logic                           kill_valid_i,
    input set_t                           kill_set_i,
    input way_t                           kill_way_i
);

  localparam stv_cfg_t Cfg = StvFormalCfg;
  localparam int unsigned Ways = Cfg.Ways;
  localparam int unsigned Lines = Cfg.Sets * Cfg.Ways;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic          [    Threads-1:0]           tx_rsp_valid;
  tx_rsp_t       [    Threads-1:0]           tx_rsp;
  logic          [    Threads-1:0]           note_valid;
  abort_note_t   [    Threads-1:0]           note;
  logic          [    Threads-1:0]           txs_abort_valid;
  abort_req_t    [    Threads-1:0]           txs_abort;
  logic                                      txs_parity_error;
  thread_state_t [    Threads-1:0]           thread_state;
  logic          [    Threads-1:0]           thread_end;
  flash_t                                    flash;
  logic                                      txop_ready;
  logic                                      store_wake;
  logic                                      token_valid;
  logic                                      token_release;
  tm_event_t                                 tm_event;
  set_t          [LookupPorts-1:0]           state_set;
  line_state_t   [LookupPorts-1:0][Ways-1:0] state_word;
  logic          [LookupPorts-1:0]           state_error;
  line_state_t   [       Ways-1:0]           victim_state;
  line_state_t                               scrub_state;
  logic                                      inject_done;
  logic                                      err_valid;
  err_event_t                                err;

  stv_abt #(
      .Cfg(Cfg)
  ) u_abt (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .txop_valid_i        (txop_valid_i),
      .txop_i              (txop_i),
      .txop_ready_o        (txop_ready),
      .tx_rsp_valid_o      (tx_rsp_valid),
      .tx_rsp_o            (tx_rsp),
      .abort_note_valid_o  (note_valid),
      .abort_note_o        (note),
      .abort_valid_i       (abort_valid_i),
      .abort_i             (abort_i),
      .txs_abort_valid_i   (txs_abort_valid),
      .txs_abort_i         (txs_abort),
      .txs_parity_error_i  (txs_parity_error),
      .store_empty_i       (store_empty_i),
      .thread_state_o      (thread_state),
      .thread_end_o        (thread_end),
      .flash_o             (flash),
      .store_wake_o        (store_wake),
      .token_valid_o       (token_valid),
      .token_release_o     (token_release),
      .token_ready_i       (token_ready_i),
      .token_grant_i       (token_grant_i),
      .token_release_done_i(token_release_done_i),
      .tm_event_o          (tm_event)
  );

  // Lookup ports 0 and 1 read the two sets, so every line is visible
  for (genvar port = 0; port < LookupPorts; port++) begin : gen_state_set
    assign state_set[port] = set_t'(port % Cfg.Sets);
  end

  stv_txs #(
      .Cfg(Cfg)
  ) u_txs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .update_valid_i    (update_valid_i),
      .update_i          (update_i),
      .kill_valid_i      (kill_valid_i),
      .kill_set_i        (kill_set_i),
      .kill_way_i        (kill_way_i),
      .kill_addr_i       ('0),
      .state_set_i       (state_set),
      .state_o           (state_word),
      .state_error_o     (state_error),
      .victim_set_i      ('0),
      .victim_state_o    (victim_state),
      .scrub_set_i       ('0),
      .scrub_way_i       ('0),
      .scrub_state_o     (scrub_state),
      .flash_i           (flash),
      .copy_keep_i       ('0),
      .thread_state_i    (thread_state),
      .abort_valid_o     (txs_abort_valid),
      .abort_o           (txs_abort),
      .parity_error_o    (txs_parity_error),
      .locate_ready_i    (1'b1),
      .locate_rsp_valid_i(1'b0),
      .locate_addr_i     ('0),
      .locate_tag_error_i(1'b0),
      .inject_valid_i    (1'b0),
      .inject_i          ('0),
      .inject_done_o     (inject_done),
      .err_valid_o       (err_valid),
      .err_o             (err)
  );

  // ===========================================================================
  // Observed state
  // ===========================================================================

  logic [Threads-1:0][Lines-1:0] line_rd;
  logic [Threads-1:0][Lines-1:0] line_wr;
  logic [  Lines-1:0]            rewritten;

  always_comb begin
    for (int line = 0; line < Lines; line++) begin
      for (int thread = 0; thread < Threads; thread++) begin
        line_rd[thread][line] = state_word[line/Ways][line%Ways].rd[thread];
        line_wr[thread][line] = state_word[line/Ways][line%Ways].wr[thread];
      end
    end
  end

  // A line rewritten whole (install, invalidation, tag kill) may lose its W
  // bit outside a flash, because the line itself leaves
  always_comb begin
    rewritten = '0;
    for (int port = 0; port < UpdatePorts; port++) begin
      if (update_valid_i[port] &&
          (update_i[port].kind == UPD_INSTALL || update_i[port].kind == UPD_INVALIDATE)) begin
        rewritten[int'(update_i[port].set[0])*Ways+int'(update_i[port].way[0])] = 1'b1;
      end
    end
    if (kill_valid_i) begin
      rewritten[int'(kill_set_i[0])*Ways+int'(kill_way_i[0])] = 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Proof-only registers: the first cycle is in reset, and every property
  // looks one cycle back across two cycles out of reset.
  logic                            init_q = 1'b1;
  logic                            past_q = 1'b0;
  flash_t                          flash_q;
  logic   [Threads-1:0][Lines-1:0] wr_q;
  logic   [  Lines-1:0]            rewritten_q;
  logic   [Threads-1:0]            store_empty_q;

  always_ff @(posedge clk_i) begin
    init_q        <= 1'b0;
    past_q        <= rst_ni;
    flash_q       <= flash;
    wr_q          <= line_wr;
    rewritten_q   <= rewritten;
    store_empty_q <= store_empty_i;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // Requester rules: interlocks keep two ports off one line except two
  // SET_READs from the load pipes, and a conflict aborts the holder before a
  // second thread gets W on a line
  function automatic int line_of(line_update_t update);
    return int'(update.set[0]) * Ways + int'(update.way[0]);
  endfunction

  always_comb begin
    for (int port = 0; port < UpdatePorts; port++) begin
      if (update_valid_i[port]) begin
        assume (!(&update_i[port].wr));
        if (update_i[port].kind == UPD_SET_WRITE || update_i[port].kind == UPD_INSTALL) begin
          for (int thread = 0; thread < Threads; thread++) begin
            if (update_i[port].wr[thread]) begin
              assume (line_wr[1-thread][line_of(update_i[port])] == 1'b0);
            end
          end
        end
        for (int other = port + 1; other < UpdatePorts; other++) begin
          if (update_valid_i[other] && line_of(update_i[port]) == line_of(update_i[other])) begin
            assume (port == UpdateLd0 && other == UpdateLd1 &&
                    update_i[port].kind == UPD_SET_READ && update_i[other].kind == UPD_SET_READ);
          end
        end
      end
    end
  end

  for (genvar thread = 0; thread < Threads; thread++) begin : gen_check
    always_ff @(posedge clk_i) begin
      if (!init_q && past_q && rst_ni) begin
        // One flash per thread per cycle
        a_one_flash : assert (!(flash.commit[thread] && flash.rollback[thread]));

        // After a flash of thread t no line holds R[t] or W[t]
        if (flash_q.commit[thread] || flash_q.rollback[thread]) begin
          a_flash_clears : assert (line_rd[thread] == '0 && line_wr[thread] == '0);
        end

        // No W[t] is cleared without the whole flash of t
        a_w_atomic :
        assert (flash_q.commit[thread] || flash_q.rollback[thread] ||
                (wr_q[thread] & ~rewritten_q & ~line_wr[thread]) == '0);

        // A commit is decided after the store drain and answered OK in the
        // cycle after its flash
        if (flash.commit[thread]) begin
          a_commit_drained : assert (store_empty_q[thread]);
        end
        if (flash_q.commit[thread]) begin
          a_commit_answer : assert (tx_rsp_valid[thread] && tx_rsp[thread].status == TX_OK);
        end

        // Reachability of the cases above
        c_commit_with_w : cover (flash.commit[thread] && line_wr[thread] != '0);
        c_rollback_with_w : cover (flash.rollback[thread] && line_wr[thread] != '0);
      end
    end
  end

endmodule
