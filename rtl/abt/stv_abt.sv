// =============================================================================
// stv_abt.sv : Commit and abort sequencer
// =============================================================================

module stv_abt
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg          = StvDefaultCfg,
    parameter type      tx_rsp_t     = stv_pkg::tx_rsp_t,
    parameter type      abort_note_t = stv_pkg::abort_note_t
) (
    input logic clk_i,
    input logic rst_ni,

    // TX operations in program order
    input  logic                      txop_valid_i,
    input  txop_req_t                 txop_i,
    output logic                      txop_ready_o,
    output logic        [Threads-1:0] tx_rsp_valid_o,
    output tx_rsp_t     [Threads-1:0] tx_rsp_o,
    output logic        [Threads-1:0] abort_note_valid_o,
    output abort_note_t [Threads-1:0] abort_note_o,

    // Abort requests
    input logic       [AbortSources-1:0] abort_valid_i,
    input abort_req_t [AbortSources-1:0] abort_i,
    input logic       [     Threads-1:0] txs_abort_valid_i,
    input abort_req_t [     Threads-1:0] txs_abort_i,
    input logic                          txs_parity_error_i,

    // Thread state and flash
    input  logic          [Threads-1:0] store_empty_i,
    output thread_state_t [Threads-1:0] thread_state_o,
    output logic          [Threads-1:0] thread_end_o,
    output flash_t                      flash_o,
    output logic                        store_wake_o,

    // Escalation token
    output logic token_valid_o,
    output logic token_release_o,
    input  logic token_ready_i,
    input  logic token_grant_i,
    input  logic token_release_done_i,

    // Events
    output tm_event_t tm_event_o
);

  localparam int unsigned Requests = AbortSources + Threads;

  // The snoop unit registers its requests once after the decision
  localparam logic [Requests-1:0] LateRequests = Requests'(1) << AbortSnp;

  logic       [ Threads-1:0] busy;
  logic       [ Threads-1:0] accept;
  logic       [Requests-1:0] request_valid;
  abort_req_t [Requests-1:0] request;
  logic       [ Threads-1:0] signature;
  logic       [ Threads-1:0] commit;
  logic       [ Threads-1:0] rollback;
  logic       [ Threads-1:0] committed;
  logic       [ Threads-1:0] wake;
  logic       [ Threads-1:0] token_request;
  logic       [ Threads-1:0] token_grant;
  logic       [ Threads-1:0] token_release;
  logic                      token_acquired;

  // One operation per thread is in progress at a time
  assign txop_ready_o = !busy[txop_i.thread];

  always_comb begin
    for (int thread = 0; thread < Threads; thread++) begin
      accept[thread] = txop_valid_i && txop_ready_o && int'(txop_i.thread) == thread;
    end
  end

  assign request_valid = {txs_abort_valid_i, abort_valid_i};
  assign request       = {txs_abort_i, abort_i};

  // ===========================================================================
  // Threads
  // ===========================================================================

  for (genvar thread = 0; thread < Threads; thread++) begin : gen_thread
    stv_abt_thread #(
        .Cfg         (Cfg),
        .tx_rsp_t    (tx_rsp_t),
        .abort_note_t(abort_note_t),
        .Thread      (thread),
        .Requests    (Requests),
        .LateRequests(LateRequests)
    ) u_thread (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .op_accept_i    (accept[thread]),
        .op_i           (txop_i),
        .busy_o         (busy[thread]),
        .rsp_valid_o    (tx_rsp_valid_o[thread]),
        .rsp_o          (tx_rsp_o[thread]),
        .request_valid_i(request_valid),
        .request_i      (request),
        .note_valid_o   (abort_note_valid_o[thread]),
        .note_o         (abort_note_o[thread]),
        .signature_o    (signature[thread]),
        .parity_error_i (txs_parity_error_i),
        .store_empty_i  (store_empty_i[thread]),
        .state_o        (thread_state_o[thread]),
        .commit_o       (commit[thread]),
        .rollback_o     (rollback[thread]),
        .committed_o    (committed[thread]),
        .wake_o         (wake[thread]),
        .live_end_o     (thread_end_o[thread]),
        .token_request_o(token_request[thread]),
        .token_grant_i  (token_grant[thread]),
        .token_release_o(token_release[thread])
    );
  end

  assign flash_o.commit   = commit;
  assign flash_o.rollback = rollback;
  assign store_wake_o     = |wake;

  // ===========================================================================
  // Escalation token
  // ===========================================================================

  stv_abt_token u_token (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .request_i           (token_request),
      .grant_o             (token_grant),
      .release_i           (token_release),
      .token_valid_o       (token_valid_o),
      .token_release_o     (token_release_o),
      .token_ready_i       (token_ready_i),
      .token_grant_i       (token_grant_i),
      .token_release_done_i(token_release_done_i),
      .acquired_o          (token_acquired)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  logic token_acquired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_acquired_q <= 1'b0;
    end else begin
      token_acquired_q <= token_acquired;
    end
  end

  always_comb begin
    tm_event_o                 = '0;
    tm_event_o.commit          = committed;
    tm_event_o.aborted         = abort_note_valid_o;
    tm_event_o.cause0          = abort_note_valid_o[0] ? abort_note_o[0].cause : CAUSE_NONE;
    tm_event_o.cause1          = abort_note_valid_o[1] ? abort_note_o[1].cause : CAUSE_NONE;
    tm_event_o.signature_abort = signature;
    tm_event_o.token_acquired  = token_acquired_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  for (genvar thread = 0; thread < Threads; thread++) begin : gen_check
    a_one_flash_per_thread :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(flash_o.commit[thread] && flash_o.rollback[thread]));

    // A commit flash turned into a rollback is noted in the next cycle
    a_note_one_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        abort_note_valid_o[thread] |-> flash_o.rollback[thread] || $past(
        flash_o.rollback[thread]
    ));

    a_commit_response :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flash_o.commit[thread] |=> tx_rsp_valid_o[thread] && tx_rsp_o[thread].status == TX_OK);

    a_response_thread :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tx_rsp_valid_o[thread] |-> int'(tx_rsp_o[thread].thread) == thread);
  end

  // One response per accepted operation, in order
  for (genvar thread = 0; thread < Threads; thread++) begin : gen_count
    logic [1:0] outstanding_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + 2'(accept[thread]) - 2'(tx_rsp_valid_o[thread]);
      end
    end

    a_one_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= 2'd1);

    a_one_response_per_op :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tx_rsp_valid_o[thread] |-> outstanding_q == 2'd1);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
