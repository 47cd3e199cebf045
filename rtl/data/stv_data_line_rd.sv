// =============================================================================
// stv_data_line_rd.sv : Whole-line read engine
// =============================================================================

module stv_data_line_rd
  import stv_pkg::*;
  import stv_secded_pkg::check_bits;
  import stv_secded_pkg::syndrome_t;
#(
    parameter stv_cfg_t Cfg             = StvDefaultCfg,
    parameter type      line_read_req_t = stv_pkg::line_read_req_t,
    parameter type      line_read_rsp_t = stv_pkg::line_read_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           req_valid_i,
    input  line_read_req_t req_i,
    output logic           req_ready_o,
    output logic           rsp_valid_o,
    output line_read_rsp_t rsp_o,

    // Store data buffer drain
    input  sdb_slot_t [Cfg.StoreBufferEntries-1:0] sdb_slot_i,
    output sdb_slot_t                              drain_o,

    // Bank requests, one per word of the line
    output logic  [    LineWords-1:0]                    words_o,
    output logic                                         half_o,
    output logic  [row_bits(Cfg)-1:0]                    row_o,
    input  logic  [    LineWords-1:0]                    grant_i,
    input  code_t [        Banks-1:0]                    bank_rdata_i,
    input  logic  [        Banks-1:0]                    bank_we_i,
    input  logic  [        Banks-1:0][row_bits(Cfg)-1:0] bank_row_i,

    // Correction write-back and error events, one word at a time
    output logic                           wb_valid_o,
    output logic       [     BankBits-1:0] wb_bank_o,
    output logic       [row_bits(Cfg)-1:0] wb_row_o,
    output code_t                          wb_code_o,
    input  logic                           wb_ready_i,
    output logic                           event_valid_o,
    output err_event_t                     event_o,
    input  logic                           event_ready_i
);

  localparam int unsigned WayBits = way_bits(Cfg);
  localparam int unsigned RowBits = row_bits(Cfg);
  localparam int unsigned WordIndexBits = $clog2(LineWords);

  typedef logic [RowBits-1:0] row_t;
  typedef logic [LineWords-1:0] words_t;

  typedef enum logic [2:0] {
    IDLE,
    DRAIN,
    READ,
    DECODE,
    REPORT
  } state_e;

  state_e         state_q;
  // The read kind does not change how the line is read
  // verilator lint_off UNUSEDSIGNAL
  line_read_req_t req_q;
  // verilator lint_on UNUSEDSIGNAL
  words_t         requested_q;
  words_t         arrived_q;
  words_t         capture_q;
  words_t         cancel_q;
  code_t          codes_q     [LineWords];
  syndrome_t      syndromes_q [LineWords];
  row_t           row;
  logic           half;

  assign half = req_q.set[0];
  assign row  = row_t'(((32'(req_q.set) >> 1) << WayBits) | 32'(req_q.way));

  // ===========================================================================
  // Drain wait
  // ===========================================================================

  logic pending_store;

  always_comb begin
    pending_store = 1'b0;
    for (int unsigned i = 0; i < Cfg.StoreBufferEntries; i++) begin
      if (sdb_slot_i[i].valid && !sdb_slot_i[i].waiting && sdb_slot_i[i].set == req_q.set
          && sdb_slot_i[i].way == req_q.way) begin
        pending_store = 1'b1;
      end
    end
  end

  assign drain_o.valid = state_q == DRAIN;
  assign drain_o.waiting = 1'b0;
  assign drain_o.set = req_q.set;
  assign drain_o.way = req_q.way;

  // ===========================================================================
  // Word reads
  // ===========================================================================

  assign words_o = state_q == READ ? ~requested_q : '0;
  assign half_o = half;
  assign row_o = row;
  assign req_ready_o = state_q == IDLE;

  // Words come back the cycle after their grant. A later write to a word
  // cancels its correction write-back. The syndrome is taken as the word
  // arrives, so that only the correction lies in front of the response.
  code_t [LineWords-1:0] arriving;

  for (genvar w = 0; w < LineWords; w++) begin : gen_arriving
    assign arriving[w] = bank_rdata_i[{half, WordIndexBits'(w)}];
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < LineWords; w++) begin
      if (capture_q[w]) begin
        codes_q[w] <= arriving[w];
        syndromes_q[w] <= check_bits(arriving[w][WordBits-1:0]) ^ arriving[w][CodeBits-1:WordBits];
      end
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  word_t  [LineWords-1:0] data;
  words_t                 corrected;
  words_t                 uncorrectable;
  words_t                 poison;
  words_t                 nonzero;
  word_t                  corrected_q   [LineWords];
  words_t                 error_q;
  words_t                 error_ue_q;

  for (genvar w = 0; w < LineWords; w++) begin : gen_dec
    assign nonzero[w] = |syndromes_q[w];

    stv_data_correct u_correct (
        .syndrome_i     (syndromes_q[w]),
        .data_i         (codes_q[w][WordBits-1:0]),
        .data_o         (data[w]),
        .corrected_o    (corrected[w]),
        .uncorrectable_o(uncorrectable[w]),
        .poison_o       (poison[w])
    );
  end

  assign rsp_valid_o = state_q == DECODE;
  always_comb begin
    rsp_o = '0;
    for (int unsigned w = 0; w < LineWords; w++) begin
      rsp_o.data[WordBits*w+:WordBits] = data[w];
    end
    rsp_o.poison = poison | uncorrectable;
    rsp_o.corrected = corrected;
  end

  // ===========================================================================
  // Report, one word per cycle
  // ===========================================================================

  words_t                     report;
  logic   [WordIndexBits-1:0] report_word;
  logic                       report_done;

  assign report = error_q;
  always_comb begin
    report_word = '0;
    for (int w = LineWords - 1; w >= 0; w--) begin
      if (report[w]) begin
        report_word = WordIndexBits'(w);
      end
    end
  end

  // Every word in error goes back, a corrected word re-encoded and an
  // uncorrectable one poisoned. The poisoned word has already left on the
  // response, so the banks must hold it poisoned or the next read logs it again.
  code_t report_code;

  stv_secded_enc u_enc (
      .data_i  (corrected_q[report_word]),
      .poison_i(error_ue_q[report_word]),
      .code_o  (report_code)
  );

  assign wb_valid_o = state_q == REPORT && !cancel_q[report_word];
  assign wb_bank_o = {half, report_word};
  assign wb_row_o = row;
  assign wb_code_o = report_code;

  assign event_valid_o = state_q == REPORT;
  always_comb begin
    event_o = '0;
    event_o.cls = error_ue_q[report_word] ? ERR_DATA_UE : ERR_DATA_CE;
    event_o.unit = UNIT_DATA;
    event_o.addr_valid = 1'b1;
    event_o.addr = {req_q.addr, WordIndexBits'(report_word), 3'b000};
    event_o.syndrome = syndromes_q[report_word];
  end

  assign report_done = event_ready_i && (!wb_valid_o || wb_ready_i);

  // ===========================================================================
  // Control
  // ===========================================================================

  words_t written_now;

  always_comb begin
    for (int unsigned w = 0; w < LineWords; w++) begin
      written_now[w] = bank_we_i[{half, WordIndexBits'(w)}]
                       && bank_row_i[{half, WordIndexBits'(w)}] == row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IDLE;
      requested_q <= '0;
      arrived_q <= '0;
      capture_q <= '0;
      cancel_q <= '0;
      error_q <= '0;
    end else begin
      capture_q <= '0;
      unique case (state_q)
        IDLE: begin
          if (req_valid_i) begin
            state_q <= DRAIN;
          end
        end
        DRAIN: begin
          requested_q <= '0;
          arrived_q <= '0;
          cancel_q <= '0;
          if (!pending_store) begin
            state_q <= READ;
          end
        end
        READ: begin
          requested_q <= requested_q | grant_i;
          capture_q <= grant_i;
          arrived_q <= arrived_q | capture_q;
          cancel_q <= cancel_q | (written_now & requested_q);
          if ((arrived_q | capture_q) == '1) begin
            state_q <= DECODE;
          end
        end
        DECODE: begin
          error_q  <= corrected | uncorrectable;
          cancel_q <= cancel_q | written_now;
          state_q  <= (corrected | uncorrectable) != '0 ? REPORT : IDLE;
        end
        default: begin
          cancel_q <= cancel_q | written_now;
          if (report_done) begin
            error_q[report_word] <= 1'b0;
            if ((error_q & ~(words_t'(1) << report_word)) == '0) begin
              state_q <= IDLE;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == IDLE && req_valid_i) begin
      req_q <= req_i;
    end
    if (state_q == DECODE) begin
      error_ue_q <= uncorrectable;
      for (int unsigned w = 0; w < LineWords; w++) begin
        corrected_q[w] <= data[w];
      end
    end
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

  // The read starts only once no store of the line is left in the buffer
  a_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == DRAIN ##1 state_q == READ |-> $past(
      !pending_store
  ));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_i & ~words_o) == '0);

  a_decode_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == DECODE |-> (corrected & ~nonzero) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
