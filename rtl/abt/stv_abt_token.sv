// =============================================================================
// stv_abt_token.sv : Escalation token requests to the fabric
// =============================================================================

module stv_abt_token
  import stv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Threads
    input  logic [Threads-1:0] request_i,
    output logic [Threads-1:0] grant_o,
    input  logic [Threads-1:0] release_i,

    // Fabric unit
    output logic token_valid_o,
    output logic token_release_o,
    input  logic token_ready_i,
    input  logic token_grant_i,
    input  logic token_release_done_i,
    output logic acquired_o
);

  typedef enum logic [2:0] {
    TokenIdle,
    TokenAcquire,
    TokenGrantWait,
    TokenHeld,
    TokenRelease,
    TokenReleaseWait
  } token_state_e;

  token_state_e state_q;
  token_state_e state_d;
  thread_t      owner_q;
  thread_t      owner_d;
  thread_t      last_q;
  logic         granted;

  // Only one token request is outstanding, so a second escalating TXBEGIN
  // waits until the release has been answered. Threads alternate when both
  // are waiting.
  always_comb begin
    state_d = state_q;
    owner_d = owner_q;
    granted = 1'b0;
    unique case (state_q)
      TokenIdle: begin
        if (request_i != '0) begin
          state_d = TokenAcquire;
          owner_d = (request_i[!last_q] || !request_i[last_q]) ? !last_q : last_q;
        end
      end
      TokenAcquire: begin
        if (token_ready_i && token_grant_i) begin
          state_d = TokenHeld;
          granted = 1'b1;
        end else if (token_ready_i) begin
          state_d = TokenGrantWait;
        end
      end
      TokenGrantWait: begin
        if (token_grant_i) begin
          state_d = TokenHeld;
          granted = 1'b1;
        end
      end
      TokenHeld: begin
        if (release_i[owner_q]) begin
          state_d = TokenRelease;
        end
      end
      TokenRelease: begin
        if (token_ready_i && token_release_done_i) begin
          state_d = TokenIdle;
        end else if (token_ready_i) begin
          state_d = TokenReleaseWait;
        end
      end
      TokenReleaseWait: begin
        if (token_release_done_i) begin
          state_d = TokenIdle;
        end
      end
      default: state_d = TokenIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TokenIdle;
      owner_q <= '0;
      last_q  <= 1'b1;
    end else begin
      state_q <= state_d;
      owner_q <= owner_d;
      if (granted) begin
        last_q <= owner_q;
      end
    end
  end

  always_comb begin
    grant_o = '0;
    grant_o[owner_q] = granted;
  end

  assign token_valid_o   = state_q == TokenAcquire || state_q == TokenRelease;
  assign token_release_o = state_q == TokenRelease;
  assign acquired_o      = granted;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_valid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_o && !token_ready_i |=> token_valid_o && $stable(
      token_release_o
  ));

  a_grant_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_grant_i |-> state_q inside {TokenAcquire, TokenGrantWait});

  a_release_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_release_done_i |-> state_q inside {TokenRelease, TokenReleaseWait});

  a_release_by_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i != '0 |-> state_q == TokenHeld && release_i == (Threads'(1) << owner_q));

  a_grant_to_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted |-> request_i[owner_q]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
