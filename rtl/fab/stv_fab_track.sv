// =============================================================================
// stv_fab_track.sv : Outstanding requests, timers and answer routing
// =============================================================================

module stv_fab_track
  import stv_pkg::*;
#(
    parameter type         fab_req_t      = stv_pkg::fab_req_t,
    parameter type         fab_rsp_t      = stv_pkg::fab_rsp_t,
    parameter type         fab_rdat_t     = stv_pkg::fab_rdat_t,
    // Flop stages between this tracker and the ports, out and back
    parameter int unsigned BoundaryCycles = 0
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

    // Answers from the fabric, with their ids decoded by generation (and
    // beat for RDAT) and the RSP opcode decoded
    input logic                                        rsp_valid_i,
    input fab_rsp_t                                    rsp_i,
    input logic      [1:0][FabIdToken:0]               rsp_hit_i,
    input logic      [2:0]                             rsp_op_hot_i,
    input logic                                        rdat_valid_i,
    // Data beats pass around this module, only their header is read
    // verilator lint_off UNUSEDSIGNAL
    input fab_rdat_t                                   rdat_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [1:0][         1:0][FabIdToken:0] rdat_hit_i,

    // Answers taken, by id
    output logic [FabIdToken:0] rsp_take_o,
    output logic [FabIdToken:0] rdat_take_o,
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

  assign id_busy_o = out_q | data_q | quar_q | resend_pend_q;
  assign id_gen_o  = gen_q;

  // ===========================================================================
  // Answer acceptance
  // ===========================================================================

  logic        sent_tracked;
  int unsigned sent_id;

  assign sent_tracked = sent_i && sent_req_i.op != REQ_COMP_ACK && int'(sent_req_i.id) < Ids;
  assign sent_id      = sent_tracked ? int'(sent_req_i.id) : 0;

  // Acceptance is decided for every id and both generations at once and
  // picked by the decoded answer, which keeps the answer's id and generation
  // off the long paths to the completion valids. The hit vectors equal the
  // fields of rsp_i and rdat_i.
  logic [Ids-1:0]          rsp_hit;
  logic [    1:0][Ids-1:0] rdat_hit_gen;

  always_comb begin
    for (int unsigned i = 0; i < Ids; i++) begin
      rsp_hit[i] = rsp_hit_i[0][i] || rsp_hit_i[1][i];
      for (int unsigned gen = 0; gen < 2; gen++) begin
        rdat_hit_gen[gen][i] = rdat_hit_i[gen][0][i] || rdat_hit_i[gen][1][i];
      end
    end
  end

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
  logic [Ids-1:0] recent;

  if (BoundaryCycles > 0) begin : gen_recent
    logic [BoundaryCycles-1:0][Ids-1:0] recent_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        recent_q <= '0;
      end else begin
        recent_q[0] <= '0;
        if (sent_tracked) begin
          recent_q[0][sent_id] <= 1'b1;
        end
        for (int unsigned stage = 1; stage < BoundaryCycles; stage++) begin
          recent_q[stage] <= recent_q[stage-1];
        end
      end
    end

    always_comb begin
      recent = '0;
      for (int unsigned stage = 0; stage < BoundaryCycles; stage++) begin
        recent = recent | recent_q[stage];
      end
    end
  end else begin : gen_no_recent
    assign recent = '0;
  end

  // Generations a request takes. Once its resend has left it takes either,
  // before that only the generation it was sent with, which the id held
  // before the expiry flipped it.
  //
  // An RDAT beat and an RSP for one id in one cycle are two answers to one
  // request. The data beat is taken, and the RSP counts as the other answer.
  logic [    1:0][Ids-1:0] gen_ok;
  logic [    2:0][Ids-1:0] fits;
  logic [Ids-1:0]          rdat_first_hit;
  logic [Ids-1:0]          rdat_second_hit;
  logic [Ids-1:0]          rdat_quar_hit;
  logic [Ids-1:0]          rsp_first_hit;
  logic [Ids-1:0]          rsp_quar_hit;

  always_comb begin
    for (int unsigned i = 0; i < Ids; i++) begin
      for (int unsigned gen = 0; gen < 2; gen++) begin
        gen_ok[gen][i] = (resent_q[i] && !resend_pend_q[i]) ||
            1'(gen) == (gen_q[i] ^ resend_pend_q[i]);
      end
      rdat_first_hit[i] = out_q[i] && !recent[i] &&
          ((rdat_hit_gen[0][i] && gen_ok[0][i]) || (rdat_hit_gen[1][i] && gen_ok[1][i]));
      rdat_second_hit[i] = !rdat_first_hit[i] && data_q[i] &&
          rdat_hit_i[take_gen_q[i]][!take_beat_q[i]][i];
      rdat_quar_hit[i] = !rdat_first_hit[i] && !rdat_second_hit[i] && quar_q[i] &&
          !resend_pend_q[i] && rdat_hit_gen[quar_gen_q[i]][i];
      for (int unsigned op = 0; op < 3; op++) begin
        fits[op][i] = rsp_op_hot_i[op] && answers(op_q[i], fab_rsp_op_e'(op));
      end
      rsp_first_hit[i] = out_q[i] && !recent[i] && (fits[0][i] || fits[1][i] || fits[2][i]) &&
          !rdat_first_hit[i] &&
          ((rsp_hit_i[0][i] && gen_ok[0][i]) || (rsp_hit_i[1][i] && gen_ok[1][i]));
      rsp_quar_hit[i] = !rsp_first_hit[i] && quar_q[i] && !resend_pend_q[i] &&
          rsp_hit_i[quar_gen_q[i]][i];
    end
  end

  assign rdat_take_o = rdat_first_hit | rdat_second_hit;
  assign rsp_take_o = rsp_first_hit;

  assign token_grant_o = rsp_first_hit[FabIdToken] && rsp_op_hot_i[RSP_COMP] &&
                         op_q[FabIdToken] == REQ_TOKEN_ACQ;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q         <= '0;
      timed_q       <= '0;
      resent_q      <= '0;
      resend_pend_q <= '0;
      gen_q         <= '0;
      data_q        <= '0;
      take_gen_q    <= '0;
      take_beat_q   <= '0;
      quar_q        <= '0;
      quar_gen_q    <= '0;
      quar_beats_q  <= '0;
      op_q          <= '{default: REQ_RD_SHARED};
      addr_q        <= '0;
      timer_q       <= '0;
    end else begin

      // Timers run while waiting for an answer and during quarantine. A
      // resend still waiting for a credit holds both, so the rest of an id
      // answered before its resend left is counted from the resend.
      for (int unsigned i = 0; i < Ids; i++) begin
        if ((out_q[i] || quar_q[i]) && !resend_pend_q[i]) begin
          timer_q[i] <= timer_q[i] + 1'b1;
        end
        if (quar_expire[i]) begin
          quar_q[i] <= 1'b0;
          gen_q[i]  <= !quar_gen_q[i];
        end
      end

      // New request
      if (sent_tracked) begin
        out_q[sent_id]    <= 1'b1;
        timed_q[sent_id]  <= sent_req_i.op != REQ_TOKEN_ACQ;
        resent_q[sent_id] <= 1'b0;
        op_q[sent_id]     <= sent_req_i.op;
        addr_q[sent_id]   <= sent_req_i.addr;
        timer_q[sent_id]  <= '0;
      end

      // Resend sent
      if (resend_sent_i) begin
        resend_pend_q[resend_id] <= 1'b0;
        timer_q[resend_id]       <= '0;
      end

      // Expiry: first one resends, second one fails
      if (expire_any) begin
        if (!resent_q[expire_id]) begin
          resent_q[expire_id]      <= 1'b1;
          resend_pend_q[expire_id] <= 1'b1;
          gen_q[expire_id]         <= !gen_q[expire_id];
          timer_q[expire_id]       <= '0;
        end else begin
          out_q[expire_id] <= 1'b0;
        end
      end

      // First answer on RDAT
      for (int unsigned i = 0; i < Ids; i++) begin
        if (rdat_first_hit[i]) begin
          out_q[i]       <= 1'b0;
          data_q[i]      <= 1'b1;
          take_gen_q[i]  <= rdat_i.gen;
          take_beat_q[i] <= rdat_i.beat;

          // A resent id moves to the generation of the answer it took, so a
          // late other answer does not match its next request. While the
          // resend still waits for a credit this is done when the rest ends,
          // because the resend must leave with the flipped generation.
          if (resent_q[i] && !resend_pend_q[i]) begin
            gen_q[i] <= rdat_i.gen;
          end
          if (resent_q[i]) begin
            quar_q[i]       <= resend_pend_q[i] || !rsp_hit[i];
            quar_gen_q[i]   <= !rdat_i.gen;
            quar_beats_q[i] <= '0;
            timer_q[i]      <= '0;
          end
        end

        if (rdat_second_hit[i]) begin
          data_q[i] <= 1'b0;
        end

        // The other answer ends the quarantine
        if (rdat_quar_hit[i]) begin
          quar_beats_q[i][rdat_i.beat] <= 1'b1;
          if (quar_beats_q[i][!rdat_i.beat]) begin
            quar_q[i] <= 1'b0;
            gen_q[i]  <= !quar_gen_q[i];
          end
        end
      end

      // First answer on RSP
      for (int unsigned i = 0; i < Ids; i++) begin
        if (rsp_first_hit[i]) begin
          out_q[i] <= 1'b0;
          if (resent_q[i] && !resend_pend_q[i]) begin
            gen_q[i] <= rsp_i.gen;
          end
          if (resent_q[i]) begin
            quar_q[i]       <= 1'b1;
            quar_gen_q[i]   <= !rsp_i.gen;
            quar_beats_q[i] <= '0;
            timer_q[i]      <= '0;
          end
        end

        if (rsp_quar_hit[i]) begin
          quar_q[i] <= 1'b0;
          gen_q[i]  <= !quar_gen_q[i];
        end
      end
    end
  end

  // ===========================================================================
  // Fatal timeouts and error events
  // ===========================================================================

  logic    fatal;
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

  // A TOKEN_REL that fails leaves the token released
  assign token_release_done_o = (rsp_first_hit[FabIdToken] && rsp_op_hot_i[RSP_COMP] &&
                                 op_q[FabIdToken] == REQ_TOKEN_REL) ||
                                (fatal_valid_q && fatal_id_q == fab_id_t'(FabIdToken) &&
                                 op_q[FabIdToken] == REQ_TOKEN_REL);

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
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_new_request_on_free_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_tracked |-> !id_busy_o[sent_id]);

  a_resend_only_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resend_sent_i |-> resent_q[resend_id]);

  a_rest_covers_resend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resend_sent_i && !out_q[resend_id] |-> quar_q[resend_id]);

  a_one_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_q & data_q) == '0);

  logic rsp_known;
  logic rdat_known;

  assign rsp_known  = rsp_valid_i && int'(rsp_i.id) < Ids;
  assign rdat_known = rdat_valid_i && int'(rdat_i.id) < Ids;

  a_rsp_hit_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_hit_i[rsp_i.gen] == (rsp_known ? Ids'(1) << rsp_i.id : '0) &&
      rsp_hit_i[!rsp_i.gen] == '0);

  a_rsp_op_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i |-> rsp_op_hot_i == (int'(rsp_i.op) < 3 ? 3'(1) << rsp_i.op : '0));

  a_rdat_hit_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdat_hit_i[rdat_i.gen][rdat_i.beat] == (rdat_known ? Ids'(1) << rdat_i.id : '0) &&
      rdat_hit_i[rdat_i.gen][!rdat_i.beat] == '0 && rdat_hit_i[!rdat_i.gen] == '0);

  a_fatal_after_resend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fatal_valid_o |-> resent_q[fatal_id_o] && !out_q[fatal_id_o]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
