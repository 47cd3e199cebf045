// =============================================================================
// stv_fab_track.sv : Outstanding requests, timers and answer routing
// =============================================================================

module stv_fab_track
  import stv_pkg::*;
#(
    parameter type         fab_req_t      = stv_pkg::fab_req_t,
    parameter type         fab_rsp_t      = stv_pkg::fab_rsp_t,
    parameter type         fab_rdat_t     = stv_pkg::fab_rdat_t,
    // Flop stages between the ports and the state of this tracker, out and
    // back, counting the answer flops of this tracker
    parameter int unsigned BoundaryCycles = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests leaving on REQ
    input  logic                    sent_i,
    // The generation is kept here, so the sent copy of it is not read
    // verilator lint_off UNUSEDSIGNAL
    input  fab_req_t                sent_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic     [FabIdToken:0] id_busy_o,
    output logic     [FabIdToken:0] id_gen_o,

    // Timeout resends
    output logic     resend_valid_o,
    output fab_req_t resend_o,
    input  logic     resend_sent_i,

    // Answers at the fabric port, masked during the fabric reset
    input logic      rsp_valid_i,
    input fab_rsp_t  rsp_i,
    input logic      rdat_valid_i,
    // Data beats pass around this module, only their header is read
    // verilator lint_off UNUSEDSIGNAL
    input fab_rdat_t rdat_i,
    // verilator lint_on UNUSEDSIGNAL

    // Answers taken
    output logic mshr_rsp_valid_o,
    output logic mshr_rdat_valid_o,
    output logic wb_comp_valid_o,
    output logic token_grant_o,
    output logic token_release_done_o,

    // Timeouts
    input  logic       [15:0] timeout_i,
    output logic              fatal_valid_o,
    output fab_id_t           fatal_id_o,
    output logic              err_valid_o,
    output err_event_t        err_o
);

  localparam int unsigned Ids = FabIdToken + 1;

  if (BoundaryCycles == 0) begin : gen_boundary_error
    $error("stv_fab_track: BoundaryCycles must be at least 1");
  end

  typedef logic [16:0] timer_t;

  // ===========================================================================
  // Per-id state
  // ===========================================================================

  logic        [Ids-1:0]      out_q;
  logic        [Ids-1:0]      timed_q;
  logic        [Ids-1:0]      resent_q;
  logic        [Ids-1:0]      resend_pend_q;
  logic        [Ids-1:0]      gen_q;
  logic        [Ids-1:0]      data_q;
  logic        [Ids-1:0]      take_gen_q;
  logic        [Ids-1:0]      take_beat_q;
  logic        [Ids-1:0]      quar_q;
  logic        [Ids-1:0]      quar_gen_q;
  logic        [Ids-1:0][1:0] quar_beats_q;
  fab_req_op_e [Ids-1:0]      op_q;
  line_addr_t  [Ids-1:0]      addr_q;
  timer_t      [Ids-1:0]      timer_q;
  logic        [Ids-1:0]      id_busy_q;

  // Next state of the flags that the answer filter reads, before the
  // request sent in this cycle is added
  logic        [Ids-1:0]      out_d;
  logic        [Ids-1:0]      resent_d;
  logic        [Ids-1:0]      resend_pend_d;
  logic        [Ids-1:0]      gen_d;
  logic        [Ids-1:0]      data_d;
  logic        [Ids-1:0]      take_gen_d;
  logic        [Ids-1:0]      take_beat_d;
  logic        [Ids-1:0]      quar_d;
  logic        [Ids-1:0]      quar_gen_d;

  // Answers taken in this cycle, registered from the filter of the last one
  logic        [Ids-1:0]      rdat_first_hit;
  logic        [Ids-1:0]      rdat_second_hit;
  logic        [Ids-1:0]      rdat_quar_hit;
  logic        [Ids-1:0]      rsp_first_hit;
  logic        [Ids-1:0]      rsp_quar_hit;

  assign id_busy_o = id_busy_q;
  assign id_gen_o  = gen_q;

  logic        sent_tracked;
  int unsigned sent_id;

  assign sent_tracked = sent_i && sent_req_i.op != REQ_COMP_ACK && int'(sent_req_i.id) < Ids;
  assign sent_id      = sent_tracked ? int'(sent_req_i.id) : 0;

  // ===========================================================================
  // Answer decode
  // ===========================================================================

  // The answers at the port are decoded by id and generation (and beat for
  // RDAT), and the RSP opcode one-hot. The filter below works on these and
  // registers which answers are taken in the next cycle.
  logic [1:0][Ids-1:0]          rsp_hit_next;
  logic [2:0]                   rsp_op_hot_next;
  logic [1:0][    1:0][Ids-1:0] rdat_hit_next;
  logic [1:0][Ids-1:0]          rdat_hit_gen_next;

  always_comb begin
    rsp_hit_next  = '0;
    rdat_hit_next = '0;
    for (int unsigned op = 0; op < 3; op++) begin
      rsp_op_hot_next[op] = rsp_i.op == fab_rsp_op_e'(op);
    end
    for (int unsigned i = 0; i < Ids; i++) begin
      rsp_hit_next[rsp_i.gen][i] = rsp_valid_i && rsp_i.id == fab_id_t'(i);
      rdat_hit_next[rdat_i.gen][rdat_i.beat][i] = rdat_valid_i && rdat_i.id == fab_id_t'(i);
      for (int unsigned gen = 0; gen < 2; gen++) begin
        rdat_hit_gen_next[gen][i] = rdat_hit_next[gen][0][i] || rdat_hit_next[gen][1][i];
      end
    end
  end

  // Headers of the answers in the cycle they are taken. These copies serve
  // the state update only, so the answer flops of the unit drive its ports
  // alone.
  logic           rsp_gen_q;
  logic           rdat_gen_q;
  logic           rdat_beat_q;
  logic [Ids-1:0] rsp_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_gen_q   <= 1'b0;
      rdat_gen_q  <= 1'b0;
      rdat_beat_q <= 1'b0;
      rsp_hit_q   <= '0;
    end else begin
      rsp_gen_q   <= rsp_i.gen;
      rdat_gen_q  <= rdat_i.gen;
      rdat_beat_q <= rdat_i.beat;
      rsp_hit_q   <= rsp_hit_next[0] | rsp_hit_next[1];
    end
  end

  // ===========================================================================
  // Timers
  // ===========================================================================

  logic        [Ids-1:0] expire;
  logic        [Ids-1:0] quar_expire;
  logic                  expire_any;
  int unsigned           expire_id;
  timer_t                answer_limit;
  timer_t                rest_limit;

  // A request is seen here one cycle before it leaves and its answer one
  // cycle after it arrives, so the timeout is stretched by BoundaryCycles.
  // An answer that arrived in the last cycle of the timeout then waits in its
  // input flop when the timer runs out, and cancels the expiry of its id.
  //
  // The limits come from flops, because the timeout register reaches this
  // unit through a port and the adder and 64 compares behind it do not fit
  // in the cycle. The value is taken into timeout_q first, because the
  // compares look one cycle ahead of the timers, so that a new value is
  // judged against from the second cycle after its write.
  logic                  timeout_on_q;
  logic           [15:0] timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q    <= '0;
      answer_limit <= '0;
      rest_limit   <= '0;
      timeout_on_q <= 1'b0;
    end else begin
      timeout_q    <= timeout_i;
      answer_limit <= timer_t'(timeout_q) + timer_t'(BoundaryCycles);
      rest_limit   <= timer_t'(timeout_q);
      timeout_on_q <= timeout_q != '0;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Ids; i++) begin
      expire[i] = out_q[i] && timed_q[i] && !resend_pend_q[i] && timeout_on_q &&
                  timer_q[i] + 1'b1 >= answer_limit &&
                  !rsp_first_hit[i] && !rdat_first_hit[i];
      quar_expire[i] = quar_q[i] && !resend_pend_q[i] && timeout_on_q &&
                       timer_q[i] + 1'b1 >= rest_limit;
    end
  end

  // One expiry is handled per cycle, so that the error port and the fatal
  // port never carry two events. The others wait a cycle.
  always_comb begin
    expire_any = 1'b0;
    expire_id  = 0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (expire[i]) begin
        expire_any = 1'b1;
        expire_id  = unsigned'(i);
      end
    end
  end

  // ===========================================================================
  // Resend selection
  // ===========================================================================

  int unsigned resend_id;

  always_comb begin
    resend_valid_o = 1'b0;
    resend_id      = 0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (resend_pend_q[i]) begin
        resend_valid_o = 1'b1;
        resend_id      = unsigned'(i);
      end
    end
  end

  always_comb begin
    resend_o        = '0;
    resend_o.op     = op_q[resend_id];
    resend_o.id     = fab_id_t'(resend_id);
    resend_o.gen    = gen_q[resend_id];
    resend_o.resend = 1'b1;
    resend_o.addr   = addr_q[resend_id];
  end

  // ===========================================================================
  // State update
  // ===========================================================================

  // Flags read by the answer filter
  always_comb begin
    out_d         = out_q;
    resent_d      = resent_q;
    resend_pend_d = resend_pend_q;
    gen_d         = gen_q;
    data_d        = data_q;
    take_gen_d    = take_gen_q;
    take_beat_d   = take_beat_q;
    quar_d        = quar_q;
    quar_gen_d    = quar_gen_q;

    // End of rest
    for (int unsigned i = 0; i < Ids; i++) begin
      if (quar_expire[i]) begin
        quar_d[i] = 1'b0;
        gen_d[i]  = !quar_gen_q[i];
      end
    end

    // Resend sent
    if (resend_sent_i) begin
      resend_pend_d[resend_id] = 1'b0;
    end

    // Expiry: first one resends, second one fails
    if (expire_any) begin
      if (!resent_q[expire_id]) begin
        resent_d[expire_id]      = 1'b1;
        resend_pend_d[expire_id] = 1'b1;
        gen_d[expire_id]         = !gen_q[expire_id];
      end else begin
        out_d[expire_id] = 1'b0;
      end
    end

    // First answer on RDAT
    for (int unsigned i = 0; i < Ids; i++) begin
      if (rdat_first_hit[i]) begin
        out_d[i]       = 1'b0;
        data_d[i]      = 1'b1;
        take_gen_d[i]  = rdat_gen_q;
        take_beat_d[i] = rdat_beat_q;

        // A resent id moves to the generation of the answer it took, so a
        // late other answer does not match its next request. While the
        // resend still waits for a credit this is done when the rest ends,
        // because the resend must leave with the flipped generation.
        if (resent_q[i] && !resend_pend_q[i]) begin
          gen_d[i] = rdat_gen_q;
        end
        if (resent_q[i]) begin
          quar_d[i]     = resend_pend_q[i] || !rsp_hit_q[i];
          quar_gen_d[i] = !rdat_gen_q;
        end
      end

      if (rdat_second_hit[i]) begin
        data_d[i] = 1'b0;
      end

      // The other answer ends the quarantine
      if (rdat_quar_hit[i] && quar_beats_q[i][!rdat_beat_q]) begin
        quar_d[i] = 1'b0;
        gen_d[i]  = !quar_gen_q[i];
      end
    end

    // First answer on RSP
    for (int unsigned i = 0; i < Ids; i++) begin
      if (rsp_first_hit[i]) begin
        out_d[i] = 1'b0;
        if (resent_q[i] && !resend_pend_q[i]) begin
          gen_d[i] = rsp_gen_q;
        end
        if (resent_q[i]) begin
          quar_d[i]     = 1'b1;
          quar_gen_d[i] = !rsp_gen_q;
        end
      end

      if (rsp_quar_hit[i]) begin
        quar_d[i] = 1'b0;
        gen_d[i]  = !quar_gen_q[i];
      end
    end
  end

  // The new request is added last. It takes a free id, so no other update of
  // the cycle touches that id.
  logic [Ids-1:0] sent_mask;

  always_comb begin
    sent_mask = '0;
    if (sent_tracked) begin
      sent_mask[sent_id] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q         <= '0;
      resent_q      <= '0;
      resend_pend_q <= '0;
      gen_q         <= '0;
      data_q        <= '0;
      take_gen_q    <= '0;
      take_beat_q   <= '0;
      quar_q        <= '0;
      quar_gen_q    <= '0;
      id_busy_q     <= '0;
    end else begin
      out_q         <= out_d | sent_mask;
      resent_q      <= resent_d & ~sent_mask;
      resend_pend_q <= resend_pend_d;
      gen_q         <= gen_d;
      data_q        <= data_d;
      take_gen_q    <= take_gen_d;
      take_beat_q   <= take_beat_d;
      quar_q        <= quar_d;
      quar_gen_q    <= quar_gen_d;
      id_busy_q     <= out_d | sent_mask | data_d | quar_d | resend_pend_d;
    end
  end

  // Timers, addresses and quarantine beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timed_q      <= '0;
      quar_beats_q <= '0;
      op_q         <= '{default: REQ_RD_SHARED};
      addr_q       <= '0;
      timer_q      <= '0;
    end else begin

      // Timers run while waiting for an answer and during quarantine. A
      // resend still waiting for a credit holds both, so the rest of an id
      // answered before its resend left is counted from the resend.
      //
      // The timer of an idle id is cleared instead of the timer of a new
      // request, which keeps the send off the timer flops. A request only
      // goes out on an idle id, and nothing reads the timer before it.
      for (int unsigned i = 0; i < Ids; i++) begin
        if ((out_q[i] || quar_q[i]) && !resend_pend_q[i]) begin
          timer_q[i] <= timer_q[i] + 1'b1;
        end else if (!out_q[i] && !quar_q[i]) begin
          timer_q[i] <= '0;
        end
      end

      // New request
      if (sent_tracked) begin
        timed_q[sent_id] <= sent_req_i.op != REQ_TOKEN_ACQ;
        op_q[sent_id]    <= sent_req_i.op;
        addr_q[sent_id]  <= sent_req_i.addr;
      end

      if (resend_sent_i) begin
        timer_q[resend_id] <= '0;
      end

      if (expire_any && !resent_q[expire_id]) begin
        timer_q[expire_id] <= '0;
      end

      // First answers of a resent id start its rest
      for (int unsigned i = 0; i < Ids; i++) begin
        if (rdat_first_hit[i] && resent_q[i]) begin
          quar_beats_q[i] <= '0;
          timer_q[i]      <= '0;
        end

        if (rdat_quar_hit[i]) begin
          quar_beats_q[i][rdat_beat_q] <= 1'b1;
        end
      end

      for (int unsigned i = 0; i < Ids; i++) begin
        if (rsp_first_hit[i] && resent_q[i]) begin
          quar_beats_q[i] <= '0;
          timer_q[i]      <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Answer filter
  // ===========================================================================

  // The filter runs on the next state and the answers at the port, and its
  // results are registered for the cycle in which the answers reach the
  // input flops. The ports that other units read then leave flops.

  // Dataless answers that a request can receive. Any other one is dropped,
  // so the request times out instead of taking it.
  function automatic logic answers(fab_req_op_e req, fab_rsp_op_e rsp);
    unique case (req)
      REQ_RD_SHARED, REQ_RD_UNIQUE: return rsp == RSP_RETRY;
      REQ_UPGRADE: return rsp == RSP_GRANT_E || rsp == RSP_RETRY;
      default: return rsp == RSP_COMP;
    endcase
  endfunction

  // An answer that reached the port before its request had left it is
  // stale. Requests of the last BoundaryCycles cycles take no answer, so a
  // late answer held in an input flop never matches a new use of its id.
  //
  // The request sent in this cycle is recent in the next one, so the filter
  // leaves it out. It goes out on a free id, and the filter reads the state
  // from before it, opcode included.
  logic [BoundaryCycles-1:0][Ids-1:0] recent_q;
  logic [           Ids-1:0]          recent_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= '0;
    end else begin
      recent_q[0] <= sent_mask;
      for (int unsigned stage = 1; stage < BoundaryCycles; stage++) begin
        recent_q[stage] <= recent_q[stage-1];
      end
    end
  end

  always_comb begin
    recent_next = '0;
    for (int unsigned stage = 0; stage + 1 < BoundaryCycles; stage++) begin
      recent_next = recent_next | recent_q[stage];
    end
  end

  // Generations a request takes. Once its resend has left it takes either,
  // before that only the generation it was sent with, which the id held
  // before the expiry flipped it.
  //
  // An RDAT beat and an RSP for one id in one cycle are two answers to one
  // request. The data beat is taken, and the RSP counts as the other answer.
  logic [    1:0][Ids-1:0] gen_ok_next;
  logic [    2:0][Ids-1:0] fits_next;
  logic [Ids-1:0]          rdat_first_hit_next;
  logic [Ids-1:0]          rdat_second_hit_next;
  logic [Ids-1:0]          rdat_quar_hit_next;
  logic [Ids-1:0]          rsp_first_hit_next;
  logic [Ids-1:0]          rsp_quar_hit_next;

  always_comb begin
    for (int unsigned i = 0; i < Ids; i++) begin
      for (int unsigned gen = 0; gen < 2; gen++) begin
        gen_ok_next[gen][i] = (resent_d[i] && !resend_pend_d[i]) ||
            1'(gen) == (gen_d[i] ^ resend_pend_d[i]);
      end
      rdat_first_hit_next[i] = out_d[i] && !recent_next[i] &&
          ((rdat_hit_gen_next[0][i] && gen_ok_next[0][i]) ||
           (rdat_hit_gen_next[1][i] && gen_ok_next[1][i]));
      rdat_second_hit_next[i] = !rdat_first_hit_next[i] && data_d[i] &&
          rdat_hit_next[take_gen_d[i]][!take_beat_d[i]][i];
      rdat_quar_hit_next[i] = !rdat_first_hit_next[i] && !rdat_second_hit_next[i] && quar_d[i] &&
          !resend_pend_d[i] && rdat_hit_gen_next[quar_gen_d[i]][i];
      for (int unsigned op = 0; op < 3; op++) begin
        fits_next[op][i] = rsp_op_hot_next[op] && answers(op_q[i], fab_rsp_op_e'(op));
      end
      rsp_first_hit_next[i] = out_d[i] && !recent_next[i] &&
          (fits_next[0][i] || fits_next[1][i] || fits_next[2][i]) && !rdat_first_hit_next[i] &&
          ((rsp_hit_next[0][i] && gen_ok_next[0][i]) || (rsp_hit_next[1][i] && gen_ok_next[1][i]));
      rsp_quar_hit_next[i] = !rsp_first_hit_next[i] && quar_d[i] && !resend_pend_d[i] &&
          rsp_hit_next[quar_gen_d[i]][i];
    end
  end

  // Port flops
  logic mshr_rsp_valid_q;
  logic mshr_rdat_valid_q;
  logic wb_comp_valid_q;
  logic token_grant_q;
  logic token_release_done_q;
  logic fatal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdat_first_hit       <= '0;
      rdat_second_hit      <= '0;
      rdat_quar_hit        <= '0;
      rsp_first_hit        <= '0;
      rsp_quar_hit         <= '0;
      mshr_rsp_valid_q     <= 1'b0;
      mshr_rdat_valid_q    <= 1'b0;
      wb_comp_valid_q      <= 1'b0;
      token_grant_q        <= 1'b0;
      token_release_done_q <= 1'b0;
    end else begin
      rdat_first_hit <= rdat_first_hit_next;
      rdat_second_hit <= rdat_second_hit_next;
      rdat_quar_hit <= rdat_quar_hit_next;
      rsp_first_hit <= rsp_first_hit_next;
      rsp_quar_hit <= rsp_quar_hit_next;
      mshr_rsp_valid_q <= |rsp_first_hit_next[FabIdWbBase-1:0];
      mshr_rdat_valid_q <= |(rdat_first_hit_next[FabIdWbBase-1:0] |
                             rdat_second_hit_next[FabIdWbBase-1:0]);
      wb_comp_valid_q <= |rsp_first_hit_next[FabIdToken-1:FabIdWbBase] && rsp_op_hot_next[RSP_COMP];
      token_grant_q <= rsp_first_hit_next[FabIdToken] && rsp_op_hot_next[RSP_COMP] &&
                       op_q[FabIdToken] == REQ_TOKEN_ACQ;

      // A TOKEN_REL that fails leaves the token released
      token_release_done_q <= (rsp_first_hit_next[FabIdToken] && rsp_op_hot_next[RSP_COMP] &&
                               op_q[FabIdToken] == REQ_TOKEN_REL) ||
                              (fatal && expire_id == FabIdToken &&
                               op_q[FabIdToken] == REQ_TOKEN_REL);
    end
  end

  assign mshr_rsp_valid_o     = mshr_rsp_valid_q;
  assign mshr_rdat_valid_o    = mshr_rdat_valid_q;
  assign wb_comp_valid_o      = wb_comp_valid_q;
  assign token_grant_o        = token_grant_q;
  assign token_release_done_o = token_release_done_q;

  // ===========================================================================
  // Fatal timeouts and error events
  // ===========================================================================

  logic    fatal_valid_q;
  fab_id_t fatal_id_q;

  assign fatal = expire_any && resent_q[expire_id];

  // The fatal event leaves from flops for the same reason as the error
  // event. Its id is free a cycle before its owner hears of it, which is
  // safe because only that owner sends on the id.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_valid_q <= 1'b0;
      fatal_id_q    <= '0;
    end else begin
      fatal_valid_q <= fatal;
      if (fatal) begin
        fatal_id_q <= fab_id_t'(expire_id);
      end
    end
  end

  assign fatal_valid_o = fatal_valid_q;
  assign fatal_id_o = fatal_id_q;

  // The event leaves from flops, because the expiry pick, the address mux
  // and the port's output delay do not fit in one cycle
  err_event_t err_event;
  logic       err_valid_q;
  err_event_t err_q;

  always_comb begin
    err_event            = '0;
    err_event.cls        = fatal ? ERR_FAB_FATAL : ERR_FAB_TIMEOUT;
    err_event.unit       = UNIT_FAB;
    err_event.addr_valid = expire_id != FabIdToken;
    err_event.addr       = expire_id != FabIdToken ? {addr_q[expire_id], OffsetBits'(0)} : '0;
    err_event.syndrome   = 8'(expire_id);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= expire_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (expire_any) begin
      err_q <= err_event;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Answer filter of this cycle recomputed from the state flops, to check
  // the registered one
  logic [    1:0][Ids-1:0]          rsp_hit_check_q;
  logic [    2:0]                   rsp_op_hot_check_q;
  logic [    1:0][    1:0][Ids-1:0] rdat_hit_check_q;
  logic [    1:0][Ids-1:0]          gen_ok_check;
  logic [Ids-1:0]                   rdat_first_check;
  logic [Ids-1:0]                   rdat_second_check;
  logic [Ids-1:0]                   rdat_quar_check;
  logic [Ids-1:0]                   rsp_first_check;
  logic [Ids-1:0]                   rsp_quar_check;
  logic [Ids-1:0]                   recent;
  logic                             fits_check;
  logic                             release_done_check;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_hit_check_q    <= '0;
      rsp_op_hot_check_q <= '0;
      rdat_hit_check_q   <= '0;
    end else begin
      rsp_hit_check_q    <= rsp_hit_next;
      rsp_op_hot_check_q <= rsp_op_hot_next;
      rdat_hit_check_q   <= rdat_hit_next;
    end
  end

  logic        sent_check_q;
  int unsigned sent_id_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_check_q    <= 1'b0;
      sent_id_check_q <= 0;
    end else begin
      sent_check_q    <= sent_tracked;
      sent_id_check_q <= sent_id;
    end
  end

  assign recent = recent_next | recent_q[BoundaryCycles-1];

  always_comb begin
    for (int unsigned i = 0; i < Ids; i++) begin
      for (int unsigned gen = 0; gen < 2; gen++) begin
        gen_ok_check[gen][i] = (resent_q[i] && !resend_pend_q[i]) ||
            1'(gen) == (gen_q[i] ^ resend_pend_q[i]);
      end
      rdat_first_check[i] = out_q[i] && !recent[i] &&
          (((rdat_hit_check_q[0][0][i] || rdat_hit_check_q[0][1][i]) && gen_ok_check[0][i]) ||
           ((rdat_hit_check_q[1][0][i] || rdat_hit_check_q[1][1][i]) && gen_ok_check[1][i]));
      rdat_second_check[i] = !rdat_first_check[i] && data_q[i] &&
          rdat_hit_check_q[take_gen_q[i]][!take_beat_q[i]][i];
      rdat_quar_check[i] = !rdat_first_check[i] && !rdat_second_check[i] && quar_q[i] &&
          !resend_pend_q[i] && (rdat_hit_check_q[quar_gen_q[i]][0][i] ||
          rdat_hit_check_q[quar_gen_q[i]][1][i]);
      fits_check = 1'b0;
      for (int unsigned op = 0; op < 3; op++) begin
        fits_check = fits_check || (rsp_op_hot_check_q[op] && answers(op_q[i], fab_rsp_op_e'(op)));
      end
      rsp_first_check[i] = out_q[i] && !recent[i] && fits_check && !rdat_first_check[i] &&
          ((rsp_hit_check_q[0][i] && gen_ok_check[0][i]) ||
           (rsp_hit_check_q[1][i] && gen_ok_check[1][i]));
      rsp_quar_check[i] = !rsp_first_check[i] && quar_q[i] && !resend_pend_q[i] &&
          rsp_hit_check_q[quar_gen_q[i]][i];
    end
  end

  assign release_done_check = op_q[FabIdToken] == REQ_TOKEN_REL &&
      ((rsp_first_check[FabIdToken] && rsp_op_hot_check_q[RSP_COMP]) ||
       (fatal_valid_q && fatal_id_q == fab_id_t'(FabIdToken)));

  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_new_request_on_free_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_tracked |-> !id_busy_o[sent_id]);

  a_new_request_timer_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent_check_q |-> timer_q[sent_id_check_q] == '0);

  a_resend_only_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resend_sent_i |-> resent_q[resend_id]);

  a_rest_covers_resend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resend_sent_i && !out_q[resend_id] |-> quar_q[resend_id]);

  a_one_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_q & data_q) == '0);

  a_id_busy_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      id_busy_q == (out_q | data_q | quar_q | resend_pend_q));

  a_filter_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdat_first_hit == rdat_first_check && rdat_second_hit == rdat_second_check &&
      rdat_quar_hit == rdat_quar_check && rsp_first_hit == rsp_first_check &&
      rsp_quar_hit == rsp_quar_check);

  a_ports_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_rsp_valid_o == |rsp_first_check[FabIdWbBase-1:0] &&
      mshr_rdat_valid_o == |(rdat_first_check[FabIdWbBase-1:0] |
                             rdat_second_check[FabIdWbBase-1:0]) &&
      wb_comp_valid_o == (|rsp_first_check[FabIdToken-1:FabIdWbBase] &&
                          rsp_op_hot_check_q[RSP_COMP]) &&
      token_grant_o == (rsp_first_check[FabIdToken] && rsp_op_hot_check_q[RSP_COMP] &&
                        op_q[FabIdToken] == REQ_TOKEN_ACQ) &&
      token_release_done_o == release_done_check);

  a_fatal_after_resend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fatal_valid_o |-> resent_q[fatal_id_o] && !out_q[fatal_id_o]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
