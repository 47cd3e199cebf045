// =============================================================================
// stv_fab.sv : Fabric channels, credits and timeouts
// =============================================================================

module stv_fab
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg        = StvDefaultCfg,
    parameter type      fab_req_t  = stv_pkg::fab_req_t,
    parameter type      fab_wdat_t = stv_pkg::fab_wdat_t,
    parameter type      fab_snp_t  = stv_pkg::fab_snp_t,
    parameter type      fab_srsp_t = stv_pkg::fab_srsp_t,
    parameter type      fab_rsp_t  = stv_pkg::fab_rsp_t,
    parameter type      fab_rdat_t = stv_pkg::fab_rdat_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Fabric port
    output logic      fab_reset_o,
    output logic      fab_req_valid_o,
    output fab_req_t  fab_req_o,
    input  logic      fab_req_credit_i,
    output logic      fab_wdat_valid_o,
    output fab_wdat_t fab_wdat_o,
    input  logic      fab_wdat_credit_i,
    output logic      fab_srsp_valid_o,
    output fab_srsp_t fab_srsp_o,
    input  logic      fab_srsp_credit_i,
    input  logic      fab_snp_valid_i,
    input  fab_snp_t  fab_snp_i,
    output logic      fab_snp_credit_o,
    input  logic      fab_rsp_valid_i,
    input  fab_rsp_t  fab_rsp_i,
    input  logic      fab_rdat_valid_i,
    input  fab_rdat_t fab_rdat_i,

    // MSHR requests and answers
    input  logic      mshr_req_valid_i,
    input  fab_req_t  mshr_req_i,
    output logic      mshr_req_ready_o,
    output logic      mshr_rsp_valid_o,
    output fab_rsp_t  mshr_rsp_o,
    output logic      mshr_rdat_valid_o,
    output fab_rdat_t mshr_rdat_o,

    // Writeback requests, data and completions
    input  logic      wb_req_valid_i,
    input  fab_req_t  wb_req_i,
    output logic      wb_req_ready_o,
    input  logic      wb_wdat_valid_i,
    input  fab_wdat_t wb_wdat_i,
    output logic      wb_wdat_ready_o,
    output logic      wb_comp_valid_o,
    output fab_id_t   wb_comp_id_o,

    // Escalation token
    input  logic token_valid_i,
    input  logic token_release_i,
    output logic token_ready_o,
    output logic token_grant_o,
    output logic token_release_done_o,

    // Snoops, snoop responses and snoop data
    output logic      snp_valid_o,
    output fab_snp_t  snp_o,
    input  logic      snp_credit_return_i,
    input  logic      srsp_valid_i,
    input  fab_srsp_t srsp_i,
    output logic      srsp_ready_o,
    input  logic      sdat_valid_i,
    input  fab_wdat_t sdat_i,
    output logic      sdat_ready_o,

    // Second timeouts
    output logic    fatal_valid_o,
    output fab_id_t fatal_id_o,

    // Ids that cannot take a new request
    output logic [FabIdToken:0] id_busy_o,

    // RAS (only the timeout field is used here)
    // verilator lint_off UNUSEDSIGNAL
    input  ras_ctrl_t  ras_ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       err_valid_o,
    output err_event_t err_o,

    // Rollbacks (only the rollback field is used here)
    // verilator lint_off UNUSEDSIGNAL
    input flash_t flash_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned MaxCredits = 16;
  localparam int unsigned BoundaryCycles = 2;
  localparam int unsigned CreditBits = $clog2(MaxCredits + 1);
  localparam int unsigned SnoopCredits = Cfg.SnoopQueueDepth;
  localparam int unsigned SnoopCountBits = $clog2(SnoopCredits + 1);

  typedef logic [SnoopCountBits-1:0] snoop_count_t;

  // ===========================================================================
  // Reset handshake
  // ===========================================================================

  logic fab_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fab_reset_q <= 1'b1;
    end else begin
      fab_reset_q <= 1'b0;
    end
  end

  assign fab_reset_o = fab_reset_q;

  // ===========================================================================
  // Input flops
  // ===========================================================================

  // Nothing is taken while fab_reset_o is high, so the cycle after the block
  // leaves reset ignores the ports like the reset itself.
  logic      snp_valid_q;
  fab_snp_t  snp_q;
  fab_rsp_t  rsp_q;
  fab_rdat_t rdat_q;
  logic      req_credit_q;
  logic      wdat_credit_q;
  logic      srsp_credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q   <= 1'b0;
      snp_q         <= '0;
      rsp_q         <= '0;
      req_credit_q  <= 1'b0;
      wdat_credit_q <= 1'b0;
      srsp_credit_q <= 1'b0;
    end else begin
      snp_valid_q   <= fab_snp_valid_i && !fab_reset_q;
      req_credit_q  <= fab_req_credit_i && !fab_reset_q;
      wdat_credit_q <= fab_wdat_credit_i && !fab_reset_q;
      srsp_credit_q <= fab_srsp_credit_i && !fab_reset_q;
      if (fab_snp_valid_i) begin
        snp_q <= fab_snp_i;
      end
      if (fab_rsp_valid_i) begin
        rsp_q <= fab_rsp_i;
      end
    end
  end

  // Data beats are not reset, only their valid is
  always_ff @(posedge clk_i) begin
    if (fab_rdat_valid_i) begin
      rdat_q <= fab_rdat_i;
    end
  end

  // ===========================================================================
  // Snoops and snoop credits
  // ===========================================================================

  // The initial grant and later returns share one counter, so that a return
  // during the first grant cycles is never lost. A return is passed on at
  // once and the counter holds only credits still owed.
  snoop_count_t snoop_credit_q;
  logic         snoop_credit_send;
  logic         snoop_credit_out_q;

  assign snoop_credit_send = snoop_credit_q != '0 || snp_credit_return_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_credit_q     <= snoop_count_t'(SnoopCredits);
      snoop_credit_out_q <= 1'b0;
    end else begin
      snoop_credit_out_q <= snoop_credit_send;
      if (snoop_credit_q != '0 && !snp_credit_return_i) begin
        snoop_credit_q <= snoop_credit_q - 1'b1;
      end
    end
  end

  assign fab_snp_credit_o = snoop_credit_out_q;
  assign snp_valid_o      = snp_valid_q;
  assign snp_o            = snp_q;

  // ===========================================================================
  // Credit counters
  // ===========================================================================

  // A credit pulse in its input flop can be spent in the same cycle. The
  // counters see only the net change, so a spend at zero with a pulse in the
  // flop leaves them at zero.
  logic                  req_credit;
  logic                  wdat_credit;
  logic                  srsp_credit;
  logic                  req_take;
  logic                  wdat_take;
  logic                  srsp_take;
  logic                  req_credit_held;
  logic                  wdat_credit_held;
  logic                  srsp_credit_held;
  logic [CreditBits-1:0] req_credit_count;
  logic [CreditBits-1:0] wdat_credit_count;
  logic [CreditBits-1:0] srsp_credit_count;

  stv_credit_counter #(
      .MaxCredits(MaxCredits)
  ) u_req_credit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .credit_return_i   (req_credit_q && !req_take),
      .credit_take_i     (req_take && !req_credit_q),
      .credit_available_o(req_credit_held),
      .count_o           (req_credit_count)
  );

  stv_credit_counter #(
      .MaxCredits(MaxCredits)
  ) u_wdat_credit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .credit_return_i   (wdat_credit_q && !wdat_take),
      .credit_take_i     (wdat_take && !wdat_credit_q),
      .credit_available_o(wdat_credit_held),
      .count_o           (wdat_credit_count)
  );

  stv_credit_counter #(
      .MaxCredits(MaxCredits)
  ) u_srsp_credit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .credit_return_i   (srsp_credit_q && !srsp_take),
      .credit_take_i     (srsp_take && !srsp_credit_q),
      .credit_available_o(srsp_credit_held),
      .count_o           (srsp_credit_count)
  );

  assign req_credit  = req_credit_held || req_credit_q;
  assign wdat_credit = wdat_credit_held || wdat_credit_q;
  assign srsp_credit = srsp_credit_held || srsp_credit_q;

  // Credit of the next cycle, for the registered readies
  logic [CreditBits-1:0] wdat_count_next;
  logic [CreditBits-1:0] srsp_count_next;
  logic                  wdat_credit_next;
  logic                  srsp_credit_next;

  assign wdat_count_next  = wdat_credit_count + CreditBits'(wdat_credit_q) - CreditBits'(wdat_take);
  assign srsp_count_next  = srsp_credit_count + CreditBits'(srsp_credit_q) - CreditBits'(srsp_take);
  assign wdat_credit_next = wdat_count_next != '0 || (fab_wdat_credit_i && !fab_reset_q);
  assign srsp_credit_next = srsp_count_next != '0 || (fab_srsp_credit_i && !fab_reset_q);

  // ===========================================================================
  // Request channel
  // ===========================================================================

  typedef enum logic [1:0] {
    SRC_RESEND = 2'd0,
    SRC_MSHR   = 2'd1,
    SRC_WB     = 2'd2,
    SRC_TOKEN  = 2'd3
  } req_src_e;

  localparam int unsigned ReqSources = 4;

  logic     [  FabIdToken:0] id_busy;
  logic                      resend_valid;
  fab_req_t                  resend_req;
  fab_req_t                  token_req;
  fab_req_t [ReqSources-1:0] src_req;
  logic     [ReqSources-1:0] src_eligible;
  logic     [ReqSources-1:0] src_grant;
  req_src_e                  rr_q;
  logic     [  FabIdToken:0] id_gen;
  logic                      req_send;

  // Holding registers
  //
  // A request that does not leave in the cycle it is offered waits in its
  // source's holding register. The readies are the empty flags of these
  // registers, so they never depend on a valid or on the arbitration of the
  // same cycle. An empty register lets the offered request compete at once,
  // except for the writeback buffer. Its valid is masked by a rollback late in
  // the cycle, so its request always competes from the register, a cycle
  // later.
  logic                      mshr_hold_q;
  logic                      mshr_hold_next;
  fab_req_t                  mshr_hold_req_q;
  logic                      wb_hold_q;
  logic                      wb_hold_next;
  fab_req_t                  wb_hold_req_q;
  logic                      token_hold_q;
  logic                      token_hold_release_q;
  logic                      mshr_head_valid;
  fab_req_t                  mshr_head;
  logic                      wb_head_valid;
  fab_id_t                   wb_head_id;
  logic                      token_head_valid;
  logic                      token_head_release;

  assign mshr_head_valid    = mshr_hold_q || mshr_req_valid_i;
  assign mshr_head          = mshr_hold_q ? mshr_hold_req_q : mshr_req_i;
  assign wb_head_valid      = wb_hold_q || wb_req_valid_i;
  assign wb_head_id         = wb_hold_q ? wb_hold_req_q.id : wb_req_i.id;
  assign token_head_valid   = token_hold_q || token_valid_i;
  assign token_head_release = token_hold_q ? token_hold_release_q : token_release_i;

  always_comb begin
    token_req      = '0;
    token_req.op   = token_head_release ? REQ_TOKEN_REL : REQ_TOKEN_ACQ;
    token_req.id   = fab_id_t'(FabIdToken);
    token_req.addr = '0;
  end

  function automatic logic id_flag(logic [FabIdToken:0] flags, fab_id_t id);
    return (int'(id) <= FabIdToken) ? flags[id] : 1'b0;
  endfunction

  // New requests take the generation their id last used. COMP_ACK carries
  // the generation of the grant it ends, as given by the MSHR.
  always_comb begin
    src_req[SRC_RESEND] = resend_req;
    src_req[SRC_MSHR] = mshr_head;
    src_req[SRC_MSHR].gen = (mshr_head.op == REQ_COMP_ACK) ? mshr_head.gen :
        id_flag(id_gen, mshr_head.id);
    src_req[SRC_MSHR].resend = 1'b0;
    src_req[SRC_WB] = wb_hold_req_q;
    src_req[SRC_WB].gen = id_flag(id_gen, wb_hold_req_q.id);
    src_req[SRC_WB].resend = 1'b0;
    src_req[SRC_TOKEN] = token_req;
    src_req[SRC_TOKEN].gen = id_gen[FabIdToken];
  end

  // A clean copy taken just before a rollback would otherwise leave during
  // the writeback buffer's copy hold. It is held back in the rollback cycle
  // and the 3 cycles after it, as the writeback buffer holds its own.
  localparam int unsigned CopyWait = 3;

  logic [1:0] copy_wait_q;
  logic       copy_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_wait_q <= '0;
    end else if (|flash_i.rollback) begin
      copy_wait_q <= 2'(CopyWait);
    end else if (copy_wait_q != '0) begin
      copy_wait_q <= copy_wait_q - 1'b1;
    end
  end

  assign copy_held = (|flash_i.rollback || copy_wait_q != '0) &&
      wb_hold_req_q.op == REQ_WB_KEEP_EXCL;

  always_comb begin
    src_eligible[SRC_RESEND] = resend_valid;
    src_eligible[SRC_MSHR] = mshr_head_valid &&
        (mshr_head.op == REQ_COMP_ACK || !id_flag(id_busy, mshr_head.id));
    src_eligible[SRC_WB] = wb_hold_q && !copy_held && !id_flag(id_busy, wb_hold_req_q.id);
    src_eligible[SRC_TOKEN] = token_head_valid && !id_busy[FabIdToken];
  end

  // Round robin from the source after the last one served
  logic [1:0] candidate;

  always_comb begin
    src_grant = '0;
    candidate = '0;
    if (req_credit && !fab_reset_q) begin
      for (int unsigned step = 0; step < ReqSources; step++) begin
        candidate = 2'(int'(rr_q) + 1 + step);
        if (src_eligible[candidate] && src_grant == '0) begin
          src_grant[candidate] = 1'b1;
        end
      end
    end
  end

  assign req_send  = |src_grant;
  assign req_take  = req_send;
  assign id_busy_o = id_busy;

  fab_req_t req_next;

  always_comb begin
    req_next = '0;
    for (int unsigned s = 0; s < ReqSources; s++) begin
      if (src_grant[s]) begin
        req_next = src_req[s];
      end
    end
  end

  // Holding register update
  assign mshr_hold_next = mshr_head_valid && !src_grant[SRC_MSHR];
  assign wb_hold_next   = wb_head_valid && !src_grant[SRC_WB];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_hold_q          <= 1'b0;
      mshr_hold_req_q      <= '0;
      wb_hold_q            <= 1'b0;
      wb_hold_req_q        <= '0;
      token_hold_q         <= 1'b0;
      token_hold_release_q <= 1'b0;
    end else begin
      mshr_hold_q  <= mshr_hold_next;
      wb_hold_q    <= wb_hold_next;
      token_hold_q <= token_head_valid && !src_grant[SRC_TOKEN];
      if (!mshr_hold_q) begin
        mshr_hold_req_q <= mshr_req_i;
      end
      if (!wb_hold_q) begin
        wb_hold_req_q <= wb_req_i;
      end
      if (!token_hold_q) begin
        token_hold_release_q <= token_release_i;
      end
    end
  end

  // Output flop
  logic     req_valid_q;
  fab_req_t req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      req_valid_q <= req_send;
      if (req_send) begin
        req_q <= req_next;
      end
    end
  end

  // The MSHR and writeback readies have flops of their own, because the
  // holding flops also select the head requests
  logic mshr_req_ready_q;
  logic wb_req_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_req_ready_q <= 1'b1;
      wb_req_ready_q   <= 1'b1;
    end else begin
      mshr_req_ready_q <= !mshr_hold_next;
      wb_req_ready_q   <= !wb_hold_next;
    end
  end

  assign fab_req_valid_o  = req_valid_q;
  assign fab_req_o        = req_q;
  assign mshr_req_ready_o = mshr_req_ready_q;
  assign wb_req_ready_o   = wb_req_ready_q;
  assign token_ready_o    = !token_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= SRC_TOKEN;
    end else begin
      for (int unsigned s = 0; s < ReqSources; s++) begin
        if (src_grant[s]) begin
          rr_q <= req_src_e'(s);
        end
      end
    end
  end

  // ===========================================================================
  // Outstanding requests and answers
  // ===========================================================================

  stv_fab_track #(
      .fab_req_t     (fab_req_t),
      .fab_rsp_t     (fab_rsp_t),
      .fab_rdat_t    (fab_rdat_t),
      .BoundaryCycles(BoundaryCycles)
  ) u_track (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sent_i              (req_send && !src_grant[SRC_RESEND]),
      .sent_req_i          (req_next),
      .id_busy_o           (id_busy),
      .id_gen_o            (id_gen),
      .resend_valid_o      (resend_valid),
      .resend_o            (resend_req),
      .resend_sent_i       (src_grant[SRC_RESEND]),
      .rsp_valid_i         (fab_rsp_valid_i && !fab_reset_q),
      .rsp_i               (fab_rsp_i),
      .rdat_valid_i        (fab_rdat_valid_i && !fab_reset_q),
      .rdat_i              (fab_rdat_i),
      .mshr_rsp_valid_o    (mshr_rsp_valid_o),
      .mshr_rdat_valid_o   (mshr_rdat_valid_o),
      .wb_comp_valid_o     (wb_comp_valid_o),
      .token_grant_o       (token_grant_o),
      .token_release_done_o(token_release_done_o),
      .timeout_i           (ras_ctrl_i.fab_timeout),
      .fatal_valid_o       (fatal_valid_o),
      .fatal_id_o          (fatal_id_o),
      .err_valid_o         (err_valid_o),
      .err_o               (err_o)
  );

  assign mshr_rsp_o   = rsp_q;
  assign mshr_rdat_o  = rdat_q;
  assign wb_comp_id_o = rsp_q.id;

  // ===========================================================================
  // Data channel
  // ===========================================================================

  typedef enum logic [1:0] {
    WDAT_FREE  = 2'd0,
    WDAT_WB    = 2'd1,
    WDAT_SNOOP = 2'd2
  } wdat_owner_e;

  wdat_owner_e wdat_owner_q;
  logic        wdat_last_wb_q;
  logic        wb_turn_q;
  logic        wb_wdat_ready_q;
  logic        sdat_ready_q;
  logic        wdat_send;
  fab_wdat_t   wdat_next;
  logic        send_wb;
  logic        send_snoop;

  // The readies are flops. One source holds the turn in each cycle. The
  // turn is set at the end of the previous cycle from the line in progress
  // and the beats left waiting, so neither ready depends on a valid of its
  // own cycle.
  assign wb_wdat_ready_o = wb_wdat_ready_q;
  assign sdat_ready_o    = sdat_ready_q;
  assign send_wb         = wb_wdat_valid_i && wb_wdat_ready_o;
  assign send_snoop      = sdat_valid_i && sdat_ready_o;
  assign wdat_send       = send_wb || send_snoop;
  assign wdat_take       = wdat_send;
  assign wdat_next       = wb_turn_q ? wb_wdat_i : sdat_i;

  // Next turn
  //
  // A line's two beats go in consecutive transfers. Between lines the two
  // sources alternate while both wait, and a source that waits alone takes
  // the turn. A writeback beat that will still be held back does not count
  // as waiting, so it never keeps snoop data off the channel.
  wdat_owner_e wdat_owner_next;
  logic        wdat_last_wb_next;
  logic        wb_wait;
  logic        snoop_wait;
  logic        wb_turn_next;

  always_comb begin
    wdat_owner_next   = wdat_owner_q;
    wdat_last_wb_next = wdat_last_wb_q;
    if (wdat_send) begin
      if (!wdat_next.beat) begin
        wdat_owner_next   = send_wb ? WDAT_WB : WDAT_SNOOP;
        wdat_last_wb_next = send_wb;
      end else begin
        wdat_owner_next = WDAT_FREE;
      end
    end
  end

  assign wb_wait = wb_wdat_valid_i && !send_wb &&
      !(wdat_owner_next == WDAT_FREE && wb_head_valid && !src_grant[SRC_WB] &&
        wb_head_id == wb_wdat_i.id);
  assign snoop_wait = sdat_valid_i && !send_snoop;

  always_comb begin
    unique case (wdat_owner_next)
      WDAT_WB:    wb_turn_next = 1'b1;
      WDAT_SNOOP: wb_turn_next = 1'b0;
      default: begin
        if (wb_wait && snoop_wait) begin
          wb_turn_next = !wdat_last_wb_next;
        end else if (wb_wait || snoop_wait) begin
          wb_turn_next = wb_wait;
        end else begin
          wb_turn_next = wb_turn_q;
        end
      end
    endcase
  end

  // Next readies
  //
  // A writeback's first beat is not taken while its REQ waits in the
  // holding register, so the data never leaves ahead of its request. A beat
  // that waits in this cycle is compared with the register now, and a new
  // beat is held back for one cycle while any writeback REQ waits.
  logic wb_first_clear_next;
  logic wb_first_blocked_next;

  assign wb_first_clear_next = wb_wdat_valid_i && !send_wb && wb_head_id != wb_wdat_i.id;
  assign wb_first_blocked_next = wdat_owner_next == WDAT_FREE && wb_hold_next &&
      !wb_first_clear_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdat_owner_q    <= WDAT_FREE;
      wdat_last_wb_q  <= 1'b0;
      wb_turn_q       <= 1'b1;
      wb_wdat_ready_q <= 1'b0;
      sdat_ready_q    <= 1'b0;
    end else begin
      wdat_owner_q    <= wdat_owner_next;
      wdat_last_wb_q  <= wdat_last_wb_next;
      wb_turn_q       <= wb_turn_next;
      wb_wdat_ready_q <= wdat_credit_next && wb_turn_next && !wb_first_blocked_next;
      sdat_ready_q    <= wdat_credit_next && !wb_turn_next;
    end
  end

  // Output flop
  logic      wdat_valid_q;
  fab_wdat_t wdat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdat_valid_q <= 1'b0;
    end else begin
      wdat_valid_q <= wdat_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wdat_send) begin
      wdat_q <= wdat_next;
    end
  end

  assign fab_wdat_valid_o = wdat_valid_q;
  assign fab_wdat_o       = wdat_q;

  // ===========================================================================
  // Snoop response channel
  // ===========================================================================

  logic      srsp_ready_q;
  logic      srsp_valid_q;
  fab_srsp_t srsp_q;

  assign srsp_ready_o = srsp_ready_q;
  assign srsp_take    = srsp_valid_i && srsp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srsp_ready_q <= 1'b0;
      srsp_valid_q <= 1'b0;
      srsp_q       <= '0;
    end else begin
      srsp_ready_q <= srsp_credit_next;
      srsp_valid_q <= srsp_take;
      if (srsp_take) begin
        srsp_q <= srsp_i;
      end
    end
  end

  assign fab_srsp_valid_o = srsp_valid_q;
  assign fab_srsp_o       = srsp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic                       wdat_first_snoop_q;
  logic                       wb_first_clear_q;
  logic                       wdat_go;
  fab_id_t                    wdat_first_id_q;
  logic    [SnoopCountBits:0] snoops_granted_q;
  logic    [    CreditBits:0] req_port_credits_q;
  logic    [    CreditBits:0] wdat_port_credits_q;
  logic    [    CreditBits:0] srsp_port_credits_q;

  always_ff @(posedge clk_i) begin
    if (wdat_send && !wdat_next.beat) begin
      wdat_first_snoop_q <= wdat_next.snoop;
      wdat_first_id_q    <= wdat_next.id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_first_clear_q <= 1'b0;
    end else begin
      wb_first_clear_q <= wb_first_clear_next;
    end
  end

  assign wdat_go = wdat_credit && !fab_reset_q;

  // Credits and snoops as the fabric counts them at the ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoops_granted_q    <= '0;
      req_port_credits_q  <= '0;
      wdat_port_credits_q <= '0;
      srsp_port_credits_q <= '0;
    end else begin
      snoops_granted_q <= snoops_granted_q + (SnoopCountBits + 1)'(fab_snp_credit_o) -
          (SnoopCountBits + 1)'(fab_snp_valid_i && !fab_reset_q);
      req_port_credits_q <= req_port_credits_q +
          (CreditBits + 1)'(fab_req_credit_i && !fab_reset_q) - (CreditBits + 1)'(fab_req_valid_o);
      wdat_port_credits_q <= wdat_port_credits_q +
          (CreditBits + 1)'(fab_wdat_credit_i && !fab_reset_q) - (CreditBits + 1)'(fab_wdat_valid_o);
      srsp_port_credits_q <= srsp_port_credits_q +
          (CreditBits + 1)'(fab_srsp_credit_i && !fab_reset_q) - (CreditBits + 1)'(fab_srsp_valid_o);
    end
  end

  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_req_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_send |-> req_credit);

  a_wdat_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wdat_send |-> wdat_credit);

  a_srsp_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) srsp_take |-> srsp_credit);

  a_req_port_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_valid_o |-> req_port_credits_q != '0);

  a_wdat_port_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_wdat_valid_o |-> wdat_port_credits_q != '0);

  a_srsp_port_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_srsp_valid_o |-> srsp_port_credits_q != '0);

  a_readies_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_req_ready_o == !mshr_hold_q && wb_req_ready_o == !wb_hold_q &&
      wb_wdat_ready_o == (wdat_go && wb_turn_q &&
                          !(wdat_owner_q == WDAT_FREE && wb_hold_q && !wb_first_clear_q)) &&
      sdat_ready_o == (wdat_go && !wb_turn_q) && srsp_ready_o == (srsp_credit && !fab_reset_q));

  a_nothing_sent_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_reset_o |-> !fab_req_valid_o && !fab_wdat_valid_o && !fab_srsp_valid_o &&
      !fab_snp_credit_o);

  a_credit_counts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(req_credit_count) <= MaxCredits && int'(wdat_credit_count) <= MaxCredits &&
      int'(srsp_credit_count) <= MaxCredits);

  a_snoop_within_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_snp_valid_i && !fab_reset_q |-> snoops_granted_q != '0);

  a_snoop_credits_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(snoops_granted_q) + int'(snoop_credit_q) + int'(snoop_credit_out_q) + int'(snp_valid_q) <=
      SnoopCredits);

  a_one_request_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(src_grant));

  a_mshr_hold_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_hold_q && !src_grant[SRC_MSHR] |=> mshr_hold_q && $stable(
      mshr_hold_req_q
  ));

  a_copy_held_after_rollback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_held |-> !src_grant[SRC_WB]);

  a_wb_hold_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_hold_q && !src_grant[SRC_WB] |=> wb_hold_q && $stable(
      wb_hold_req_q
  ));

  a_token_hold_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_hold_q && !src_grant[SRC_TOKEN] |=> token_hold_q && $stable(
      token_hold_release_q
  ));

  a_wb_data_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdat_send && !wdat_next.snoop |-> !(wb_hold_q && wb_hold_req_q.id == wdat_next.id));

  a_mshr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_req_valid_i && !mshr_req_ready_o |=> mshr_req_valid_i && $stable(
      mshr_req_i
  ));

  // The writeback buffer withdraws a clean copy's WB_KEEP_EXCL over the hold
  // after a rollback, and may offer a request of another kind meanwhile
  a_wb_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_req_valid_i && !wb_req_ready_o && wb_req_i.op != REQ_WB_KEEP_EXCL |=> wb_req_valid_i &&
      $stable(
      wb_req_i
  ));

  a_wb_copy_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_req_valid_i && !wb_req_ready_o && wb_req_i.op == REQ_WB_KEEP_EXCL |=> !wb_req_valid_i ||
      wb_req_i.op != REQ_WB_KEEP_EXCL || $stable(
      wb_req_i
  ));

  a_token_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_i && !token_ready_o |=> token_valid_i && $stable(
      token_release_i
  ));

  a_wb_wdat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_wdat_valid_i && !wb_wdat_ready_o |=> wb_wdat_valid_i && $stable(
      wb_wdat_i
  ));

  a_sdat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sdat_valid_i && !sdat_ready_o |=> sdat_valid_i && $stable(
      sdat_i
  ));

  a_srsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      srsp_valid_i && !srsp_ready_o |=> srsp_valid_i && $stable(
      srsp_i
  ));

  a_wdat_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdat_send |-> wdat_next.beat == (wdat_owner_q != WDAT_FREE));

  a_wdat_no_interleave :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdat_send && wdat_next.beat |->
      wdat_next.snoop == wdat_first_snoop_q && wdat_next.id == wdat_first_id_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
