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
    output logic  [        Banks-1:0]                    banks_o,
    output logic  [row_bits(Cfg)-1:0]                    row_o,
    input  logic  [        Banks-1:0]                    grant_i,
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
  typedef logic [Banks-1:0] banks_t;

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
  syndrome_t      syndromes_q [LineWords];
  row_t           row;
  row_t           row_q;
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

  // The banks still to read are kept in their own flops, so that the bank
  // mask leaves without the half select.
  banks_t wanted_q;
  words_t granted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wanted_q <= '0;
    end else if (state_q == DRAIN && !pending_store) begin
      wanted_q <= half ? {words_t'('1), words_t'(0)} : {words_t'(0), words_t'('1)};
    end else if (state_q == READ) begin
      wanted_q <= wanted_q & ~grant_i;
    end else begin
      wanted_q <= '0;
    end
  end

  assign banks_o = wanted_q;
  assign granted = grant_i[Banks-1:LineWords] | grant_i[LineWords-1:0];
  assign row_o = row_q;
  assign req_ready_o = state_q == IDLE;

  // Words come back the cycle after their grant. A later write to a word
  // cancels its correction write-back. Each word is checked and corrected
  // as it arrives, so that the response leaves from flops.
  code_t     [LineWords-1:0] arriving;
  syndrome_t [LineWords-1:0] arriving_syndrome;
  word_t     [LineWords-1:0] arriving_data;
  words_t                    arriving_corrected;
  words_t                    arriving_uncorrectable;
  words_t                    arriving_poison;

  for (genvar w = 0; w < LineWords; w++) begin : gen_arriving
    assign arriving[w] = bank_rdata_i[{half, WordIndexBits'(w)}];
    assign arriving_syndrome[w] = check_bits(
        arriving[w][WordBits-1:0]
    ) ^ arriving[w][CodeBits-1:WordBits];

    stv_data_correct u_correct (
        .syndrome_i     (arriving_syndrome[w]),
        .data_i         (arriving[w][WordBits-1:0]),
        .data_o         (arriving_data[w]),
        .corrected_o    (arriving_corrected[w]),
        .uncorrectable_o(arriving_uncorrectable[w]),
        .poison_o       (arriving_poison[w])
    );
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  word_t  [LineWords-1:0] data;
  words_t                 corrected;
  words_t                 uncorrectable;
  words_t                 poison;
  words_t                 nonzero;
  words_t                 error_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < LineWords; w++) begin
      if (capture_q[w]) begin
        data[w] <= arriving_data[w];
        syndromes_q[w] <= arriving_syndrome[w];
        corrected[w] <= arriving_corrected[w];
        uncorrectable[w] <= arriving_uncorrectable[w];
        poison[w] <= arriving_poison[w];
      end
    end
  end

  for (genvar w = 0; w < LineWords; w++) begin : gen_nonzero
    assign nonzero[w] = |syndromes_q[w];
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

  // Every word in error goes back, a corrected word re-encoded and an
  // uncorrectable one poisoned. The poisoned word has already left on the
  // response, so the banks must hold it poisoned or the next read logs it again.
  //
  // The next word to report and its code are registered a step ahead, in
  // DECODE and as each word is done, so that the write-back and the event
  // leave from flops. The decoded words stay in their flops until the next
  // read.
  words_t                        report_left;
  words_t                        report_next;
  logic      [WordIndexBits-1:0] report_word_next;
  code_t                         report_code;
  logic      [WordIndexBits-1:0] report_word_q;
  words_t                        report_onehot_q;
  code_t                         report_code_q;
  syndrome_t                     report_syndrome_q;
  logic                          report_ue_q;
  logic                          report_load;
  logic                          report_done;

  assign report_left = error_q & ~report_onehot_q;

  always_comb begin
    report_next = state_q == DECODE ? corrected | uncorrectable : report_left;
    report_word_next = '0;
    for (int w = LineWords - 1; w >= 0; w--) begin
      if (report_next[w]) begin
        report_word_next = WordIndexBits'(w);
      end
    end
  end

  stv_secded_enc u_enc (
      .data_i  (data[report_word_next]),
      .poison_i(uncorrectable[report_word_next]),
      .code_o  (report_code)
  );

  assign report_load = state_q == DECODE || (state_q == REPORT && report_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_word_q   <= '0;
      report_onehot_q <= words_t'(1);
    end else if (report_load) begin
      report_word_q   <= report_word_next;
      report_onehot_q <= words_t'(1) << report_word_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_load) begin
      report_code_q <= report_code;
      report_syndrome_q <= syndromes_q[report_word_next];
      report_ue_q <= uncorrectable[report_word_next];
    end
  end

  assign wb_valid_o = state_q == REPORT && (cancel_q & report_onehot_q) == '0;
  assign wb_bank_o = {half, report_word_q};
  assign wb_row_o = row_q;
  assign wb_code_o = report_code_q;

  assign event_valid_o = state_q == REPORT;
  always_comb begin
    event_o = '0;
    event_o.cls = report_ue_q ? ERR_DATA_UE : ERR_DATA_CE;
    event_o.unit = UNIT_DATA;
    event_o.addr_valid = 1'b1;
    event_o.addr = {req_q.addr, report_word_q, 3'b000};
    event_o.syndrome = report_syndrome_q;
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
          requested_q <= requested_q | granted;
          capture_q <= granted;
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
            error_q <= report_left;
            if (report_left == '0) begin
              state_q <= IDLE;
            end
          end
        end
      endcase
    end
  end

  // The bank ports take the row from a copy loaded in DRAIN, away from the
  // buffer compare and the cancel checks.
  always_ff @(posedge clk_i) begin
    if (state_q == IDLE && req_valid_i) begin
      req_q <= req_i;
    end
    if (state_q == DRAIN) begin
      row_q <= row;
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

  a_row_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {READ, DECODE, REPORT} |-> row_q == row);

  // The read starts only once no store of the line is left in the buffer
  a_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == DRAIN ##1 state_q == READ |-> $past(
      !pending_store
  ));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_i & ~banks_o) == '0);

  a_banks_unread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      banks_o == (state_q != READ ? banks_t'(0) : half ? {~requested_q, words_t'(0)}
                                                        : {words_t'(0), ~requested_q}));

  a_decode_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == DECODE |-> (corrected & ~nonzero) == '0);

  // The registered word is the lowest one left, with its own code
  code_t ref_code;

  stv_secded_enc u_ref_enc (
      .data_i  (data[report_word_q]),
      .poison_i(uncorrectable[report_word_q]),
      .code_o  (ref_code)
  );

  a_report_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_onehot_q == words_t'(1) << report_word_q);

  a_report_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == REPORT |-> error_q[report_word_q]
      && (error_q & ((words_t'(1) << report_word_q) - 1'b1)) == '0);

  a_report_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == REPORT |-> report_code_q == ref_code
      && report_syndrome_q == syndromes_q[report_word_q]
      && report_ue_q == uncorrectable[report_word_q]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
