// =============================================================================
// stv_data_line_wr.sv : Whole-line write engine for installs
// =============================================================================

module stv_data_line_wr
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg              = StvDefaultCfg,
    parameter type      line_write_req_t = stv_pkg::line_write_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            req_valid_i,
    input  line_write_req_t req_i,
    output logic            req_ready_o,
    output logic            done_o,

    output logic  [        Banks-1:0] banks_o,
    output logic  [row_bits(Cfg)-1:0] row_o,
    output code_t [    LineWords-1:0] codes_o,
    input  logic  [        Banks-1:0] grant_i,

    // Poisoned words received from the fabric, one event per word
    output logic       event_valid_o,
    output err_event_t event_o,
    input  logic       event_ready_i
);

  localparam int unsigned WayBits = way_bits(Cfg);
  localparam int unsigned RowBits = row_bits(Cfg);

  typedef logic [RowBits-1:0] row_t;
  typedef logic [LineWords-1:0] words_t;
  typedef logic [Banks-1:0] banks_t;

  logic busy_q;
  logic done_q;
  banks_t pending_q;
  set_t set_q;
  way_t way_q;
  line_addr_t addr_q;
  code_t [LineWords-1:0] codes_q;
  code_t [LineWords-1:0] codes;

  // Encode on accept
  for (genvar w = 0; w < LineWords; w++) begin : gen_enc
    stv_secded_enc u_enc (
        .data_i  (req_i.data[WordBits*w+:WordBits]),
        .poison_i(req_i.poison[w]),
        .code_o  (codes[w])
    );
  end

  // A new line waits until the poison events of the last one have left. A
  // flop tells whether any is left, to keep the word mask off the ready.
  words_t poison_q;
  logic poison_left_q;
  logic [$clog2(LineWords)-1:0] poison_word;

  assign req_ready_o = !busy_q && !poison_left_q;

  // The last grant is reported from a flop in the next cycle, when every
  // word of the line is in its bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= busy_q && (pending_q & ~grant_i) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      pending_q <= '0;
    end else if (!busy_q) begin
      if (req_valid_i && req_ready_o) begin
        busy_q <= 1'b1;
        pending_q <= req_i.set[0] ? {words_t'('1), words_t'(0)} : {words_t'(0), words_t'('1)};
      end
    end else begin
      pending_q <= pending_q & ~grant_i;
      if ((pending_q & ~grant_i) == '0) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      set_q   <= req_i.set;
      way_q   <= req_i.way;
      addr_q  <= req_i.addr;
      codes_q <= codes;
    end
  end

  // No bank is pending while the engine is idle
  assign banks_o = pending_q;
  assign row_o   = row_t'(((32'(set_q) >> 1) << WayBits) | 32'(way_q));
  assign codes_o = codes_q;
  assign done_o  = done_q;

  always_comb begin
    poison_word = '0;
    for (int w = LineWords - 1; w >= 0; w--) begin
      if (poison_q[w]) begin
        poison_word = $clog2(LineWords)'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_q <= '0;
      poison_left_q <= 1'b0;
    end else if (req_valid_i && req_ready_o) begin
      poison_q <= req_i.poison;
      poison_left_q <= req_i.poison != '0;
    end else if (event_valid_o && event_ready_i) begin
      poison_q[poison_word] <= 1'b0;
      poison_left_q <= (poison_q & ~(words_t'(1) << poison_word)) != '0;
    end
  end

  // The error log skips this class, and the counters take it
  assign event_valid_o = poison_left_q;
  always_comb begin
    event_o = '0;
    event_o.cls = ERR_DATA_POISON;
    event_o.unit = UNIT_DATA;
    event_o.addr_valid = 1'b1;
    event_o.addr = {addr_q, poison_word, 3'b000};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));

  a_grant_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_i & ~banks_o) == '0);

  a_poison_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni) poison_left_q == (poison_q != '0));

  a_busy_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q == (pending_q != '0));

  a_pending_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (set_q[0] ? pending_q[LineWords-1:0] : pending_q[Banks-1:LineWords]) == '0);

  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
