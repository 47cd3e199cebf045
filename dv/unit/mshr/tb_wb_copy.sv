// =============================================================================
// tb_wb_copy.sv : Clean copies through the writeback buffer against marks
// =============================================================================

// The testbench reads only the outputs that it checks
// verilator lint_off UNUSEDSIGNAL

module tb_wb_copy;

  import stv_pkg::*;

  localparam int unsigned AnswerDelay = 2;
  localparam int unsigned FlushDelay = 4;
  localparam int unsigned CompDelay = 3;
  localparam int unsigned HeldComp = 40;
  localparam int unsigned CaseCycles = 160;
  localparam int unsigned MaxWritebacks = 4;

  typedef enum int {
    CASE_NONE,
    CASE_BEFORE_READ,
    CASE_ROLLBACK,
    CASE_BEFORE_CLEAN,
    CASE_REQ_STALL,
    CASE_BEATS,
    CASE_AFTER,
    CASE_COMP_MEET
  } case_e;

  // ===========================================================================
  // Clock and checks
  // ===========================================================================

  `include "tb_mshr_base.svh"

  // ===========================================================================
  // Units under test
  // ===========================================================================

  logic                             copy_valid;
  copy_req_t                        copy;
  logic                             copy_ready;
  line_lock_t                       lock;
  set_lock_t      [  LockSlots-1:0] snp_set_lock;
  logic                             flush_valid;
  set_t                             flush_set;
  way_t                             flush_way;
  flash_t                           flash;
  logic                             line_rd_valid;
  line_read_req_t                   line_rd;
  logic                             line_rd_rsp_valid;
  line_read_rsp_t                   line_rd_rsp;
  logic                             copy_wb_valid;
  wb_alloc_t                        copy_wb;
  logic                             clean_valid;
  line_update_t                     clean;
  logic                             store_wake;

  logic                             flush_wb_valid;
  wb_alloc_t                        flush_wb;
  logic           [            1:0] alloc_valid;
  wb_alloc_t      [            1:0] alloc;
  logic           [            1:0] alloc_ready;
  logic                             req_valid;
  fab_req_t                         req;
  logic                             req_ready;
  logic                             wdat_valid;
  fab_wdat_t                        wdat;
  logic                             wdat_ready;
  logic                             comp_valid;
  fab_id_t                          comp_id;
  logic                             snp_hit;
  logic                             snp_busy;
  logic                             snp_rsp_valid;
  wb_search_rsp_t                   snp_rsp;
  logic                             err_valid;
  err_event_t                       err;
  logic                             copy_source;

  logic           [SearchPorts-1:0] search_hit;

  stv_mshr_copy u_copy (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .copy_valid_i       (copy_valid),
      .copy_i             (copy),
      .copy_allowed_i     (1'b1),
      .copy_stale_i       (1'b0),
      .copy_ready_o       (copy_ready),
      .copy_live_i        (1'b0),
      .copy_done_o        (),
      .lock_o             (lock),
      .lock_way_o         (),
      .snp_set_lock_i     (snp_set_lock),
      .flush_valid_i      (flush_valid),
      .flush_set_i        (flush_set),
      .flush_way_i        (flush_way),
      .rollback_i         (flash.rollback),
      .line_rd_valid_o    (line_rd_valid),
      .line_rd_o          (line_rd),
      .line_rd_ready_i    (1'b1),
      .line_rd_rsp_valid_i(line_rd_rsp_valid),
      .line_rd_rsp_i      (line_rd_rsp),
      .wb_alloc_valid_o   (copy_wb_valid),
      .wb_alloc_o         (copy_wb),
      .wb_alloc_ready_i   (alloc_ready[0] && copy_source),
      .clean_valid_o      (clean_valid),
      .clean_o            (clean),
      .clean_ready_i      (1'b1),
      .store_wake_o       (store_wake)
  );

  stv_wb #(
      .Cfg(StvDefaultCfg)
  ) u_wb (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .alloc_valid_i       (alloc_valid),
      .alloc_i             (alloc),
      .alloc_ready_o       (alloc_ready),
      .copy_owner_i        ('0),
      .search_addr_i       ('0),
      .search_hit_o        (search_hit),
      .snp_lookup_valid_i  (1'b0),
      .snp_lookup_addr_i   ('0),
      .snp_lookup_hit_o    (snp_hit),
      .snp_lookup_busy_o   (snp_busy),
      .snp_read_valid_i    (1'b0),
      .snp_read_addr_i     ('0),
      .snp_read_rsp_valid_o(snp_rsp_valid),
      .snp_read_rsp_o      (snp_rsp),
      .fab_req_valid_o     (req_valid),
      .fab_req_o           (req),
      .fab_req_ready_i     (req_ready),
      .fab_wdat_valid_o    (wdat_valid),
      .fab_wdat_o          (wdat),
      .fab_wdat_ready_i    (wdat_ready),
      .fab_comp_valid_i    (comp_valid),
      .fab_comp_id_i       (comp_id),
      .fab_fatal_valid_i   (1'b0),
      .fab_fatal_id_i      ('0),
      .update_all_valid_i  ('0),
      .update_all_i        ('0),
      .flash_i             (flash),
      .err_valid_o         (err_valid),
      .err_o               (err)
  );

  // ===========================================================================
  // Miss unit port 0: the copy engine, or the flush of the marked line
  // ===========================================================================

  // An offer that waits keeps its source, as in the miss unit
  logic offer_q;
  logic copy_source_q;

  assign copy_source = offer_q ? copy_source_q : copy_wb_valid;
  assign alloc_valid[0] = copy_source ? copy_wb_valid : flush_wb_valid;
  assign alloc[0] = copy_source ? copy_wb : flush_wb;
  assign alloc_valid[1] = 1'b0;
  assign alloc[1] = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      copy_source_q <= 1'b0;
    end else begin
      offer_q <= alloc_valid[0] && !alloc_ready[0];
      copy_source_q <= copy_source;
    end
  end

  // ===========================================================================
  // Data array, fabric and flush models
  // ===========================================================================

  line_data_t line_data;
  int         answer_wait;
  bit         reading;

  assign line_rd_rsp_valid = reading && answer_wait >= int'(AnswerDelay);

  always_comb begin
    line_rd_rsp = '0;
    line_rd_rsp.data = line_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      reading <= 1'b0;
      answer_wait <= 0;
    end else begin
      cycle <= cycle + 1;
      if (line_rd_valid) begin
        reading <= 1'b1;
        answer_wait <= 1;
      end else if (line_rd_rsp_valid) begin
        reading <= 1'b0;
      end else if (reading) begin
        answer_wait <= answer_wait + 1;
      end
    end
  end

  // The flush offers the poisoned WB_FULL once the copy engine lets go of the
  // line, and the mark ends when the offer is taken
  bit flush_on;
  int flush_wait;

  always_comb begin
    flush_wb = '0;
    flush_wb.kind = WB_KIND_FULL;
    flush_wb.addr = copy.addr;
    flush_wb.data = line_data;
    flush_wb.poison = '1;
  end

  assign flush_wb_valid = flush_on && flush_wait >= int'(FlushDelay);

  bit flush_taken;

  always @(posedge clk) begin
    flush_taken <= flush_wb_valid && alloc_ready[0] && !copy_source;
  end

  always_ff @(posedge clk) begin
    if (!flush_on || lock.valid || copy_wb_valid) begin
      flush_wait <= 0;
    end else if (flush_wait < int'(FlushDelay)) begin
      flush_wait <= flush_wait + 1;
    end
  end

  // Writebacks seen at the fabric side of the buffer
  typedef struct {
    fab_req_op_e op;
    int          id;
    line_addr_t  addr;
    int          sent;
    int          beats;
    line_data_t  data;
    line_mask_t  poison;
    int          answered;
  } writeback_t;

  localparam int unsigned Ids = 1 << FabIdBits;

  writeback_t sent_list [  $];
  int         comp_hold;
  int         comp_at   [Ids];

  always_comb begin
    comp_valid = 1'b0;
    comp_id = '0;
    for (int id = 0; id < int'(Ids); id++) begin
      if (comp_at[id] == cycle && !comp_valid) begin
        comp_valid = 1'b1;
        comp_id = fab_id_t'(id);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) begin
        writeback_t w;
        foreach (sent_list[i]) begin
          if (sent_list[i].addr == req.addr && sent_list[i].answered < 0) begin
            fail($sformatf(
                 "writeback %s of %h sent while an earlier one waits for RSP_COMP",
                 req.op.name(),
                 req.addr
                 ));
          end
        end
        w.op = req.op;
        w.id = int'(req.id);
        w.addr = req.addr;
        w.sent = cycle;
        w.beats = 0;
        w.data = '0;
        w.poison = '0;
        w.answered = -1;
        sent_list.push_back(w);
      end
      if (wdat_valid && wdat_ready) begin
        for (int i = sent_list.size() - 1; i >= 0; i--) begin
          if (sent_list[i].id == int'(wdat.id) && sent_list[i].answered < 0) begin
            sent_list[i].data[int'(wdat.beat)*FabDataBits+:FabDataBits] = wdat.data;
            sent_list[i].poison[int'(wdat.beat)*FabBeatWords+:FabBeatWords] = wdat.poison;
            sent_list[i].beats++;
            if (wdat.beat) begin
              comp_at[int'(wdat.id)] = cycle + ((comp_hold > 0) ? comp_hold : int'(CompDelay));
              comp_hold = 0;
            end
            break;
          end
        end
      end
      if (comp_valid) begin
        foreach (sent_list[i]) begin
          if (sent_list[i].id == int'(comp_id) && sent_list[i].answered < 0) begin
            sent_list[i].answered = cycle;
          end
        end
        comp_at[int'(comp_id)] = -1;
      end
    end
  end

  // ===========================================================================
  // One copy and one mark
  // ===========================================================================

  int cleans;
  int wakes;


  always @(posedge clk) begin
    if (rst_n && clean_valid) cleans++;
    if (rst_n && store_wake) wakes++;
  end

  // Expected writebacks of the line, each with the poison mask it must carry
  task automatic expect_sent(string label, int count, fab_req_op_e op[MaxWritebacks],
                             line_mask_t poison[MaxWritebacks]);
    if (sent_list.size() != count) begin
      fail($sformatf("%s: %0d writebacks of the line, %0d expected", label, sent_list.size(), count
           ));
    end
    foreach (sent_list[i]) begin
      if (i >= count) break;
      if (sent_list[i].op != op[i] || sent_list[i].beats != 2 || sent_list[i].answered < 0) begin
        fail($sformatf(
             "%s: writeback %0d is %s with %0d beats, answered %0d, %s with two beats expected",
             label,
             i,
             sent_list[i].op.name(),
             sent_list[i].beats,
             sent_list[i].answered,
             op[i].name()
             ));
      end
      if (sent_list[i].poison != poison[i]) begin
        fail($sformatf(
             "%s: writeback %0d (%s) poison mask %h, %h expected",
             label,
             i,
             sent_list[i].op.name(),
             sent_list[i].poison,
             poison[i]
             ));
      end
      for (int word = 0; word < LineWords; word++) begin
        if (!sent_list[i].poison[word] &&
            sent_list[i].data[word*WordBits+:WordBits] != line_data[word*WordBits+:WordBits]) begin
          fail($sformatf(
               "%s: writeback %0d word %0d carries %h, %h expected",
               label,
               i,
               word,
               sent_list[i].data[word*WordBits+:WordBits],
               line_data[word*WordBits+:WordBits]
               ));
        end
      end
    end
  endtask

  task automatic run_case(case_e kind);
    int taken;
    int alloc_cycle;
    int clean_cycle;
    int mark_cycle;
    int first_beat;
    bit met;
    fab_req_op_e op[MaxWritebacks];
    line_mask_t poison[MaxWritebacks];
    string label;

    label = kind.name();
    copy = '0;
    copy.set = set_t'(9 + int'(kind));
    copy.way = way_t'(int'(kind) % 8);
    copy.addr = line_addr_t'(8192) + line_addr_t'(int'(kind));
    line_data = {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    };
    sent_list.delete();
    cleans = 0;
    wakes = 0;
    comp_hold = (kind inside {CASE_AFTER, CASE_COMP_MEET}) ? int'(HeldComp) : 0;
    req_ready = kind != CASE_REQ_STALL;
    wdat_ready = 1'b1;
    snp_set_lock = '0;
    if (kind == CASE_BEFORE_CLEAN) begin
      snp_set_lock[0].valid = 1'b1;
      snp_set_lock[0].set   = copy.set;
    end

    copy_valid = 1'b1;
    while (!copy_ready) @(negedge clk);
    taken = cycle;
    @(negedge clk);
    copy_valid  = 1'b0;

    alloc_cycle = -1;
    clean_cycle = -1;
    mark_cycle  = -1;
    first_beat  = -1;
    met         = 1'b0;
    for (int c = 0; c < int'(CaseCycles); c++) begin
      // Stimulus of this cycle, from what the units show in it
      flash.rollback = '0;
      if (kind == CASE_BEFORE_READ && cycle == taken + 2) mark_cycle = cycle;
      if (kind == CASE_ROLLBACK && clean_valid && clean_cycle < 0) begin
        flash.rollback = 2'b10;
        mark_cycle = cycle + 2;
      end
      if (kind == CASE_BEFORE_CLEAN && alloc_cycle >= 0 && mark_cycle < 0) mark_cycle = cycle + 1;
      if (kind == CASE_REQ_STALL && clean_cycle >= 0 && mark_cycle < 0) mark_cycle = cycle + 2;
      if (kind == CASE_REQ_STALL && mark_cycle >= 0 && cycle == mark_cycle + 20) req_ready = 1'b1;
      if (kind == CASE_BEATS && wdat_valid && first_beat < 0) begin
        first_beat = cycle;
        mark_cycle = cycle + 1;
      end
      if (kind == CASE_BEATS) wdat_ready = first_beat < 0 || cycle > mark_cycle + 12;
      if (kind inside {CASE_AFTER, CASE_COMP_MEET} && sent_list.size() == 1 &&
          sent_list[0].beats == 2 && mark_cycle < 0) begin
        mark_cycle = cycle + 2;
      end
      if (kind == CASE_BEFORE_CLEAN && mark_cycle >= 0 && cycle == mark_cycle + 3)
        snp_set_lock = '0;
      if (flush_taken) flush_on = 1'b0;
      if (mark_cycle >= 0 && cycle == mark_cycle) flush_on = 1'b1;
      flush_valid = flush_on;
      flush_set   = flush_on ? copy.set : '0;
      flush_way   = flush_on ? copy.way : '0;
      #1;
      // The copy's RSP_COMP comes in the cycle in which the flush's offer is
      // taken, which the registered ready marks
      if (kind == CASE_COMP_MEET && !met && flush_wb_valid && !copy_source && alloc_ready[0]) begin
        comp_at[sent_list[0].id] = cycle;
        #1;
        met = alloc_ready[0] && comp_valid;
      end
      if (copy_wb_valid && alloc_ready[0] && copy_source && copy_wb.kind == WB_KIND_KEEP_EXCL) begin
        alloc_cycle = cycle;
      end
      if (clean_valid) begin
        clean_cycle = cycle;
        if (mark_cycle >= 0 && cycle > mark_cycle) begin
          fail($sformatf(
               "%s: CLEAN update of the line after its mark in cycle %0d", label, mark_cycle));
        end
      end
      if (req_valid && req_ready && req.op == REQ_WB_KEEP_EXCL && mark_cycle >= 0 &&
          cycle >= mark_cycle && kind != CASE_REQ_STALL) begin
        fail($sformatf(
             "%s: WB_KEEP_EXCL sent in cycle %0d, marked in cycle %0d", label, cycle, mark_cycle));
      end
      @(negedge clk);
    end
    flush_on = 1'b0;
    flush_valid = 1'b0;
    req_ready = 1'b1;
    wdat_ready = 1'b1;
    snp_set_lock = '0;

    if (wakes != 1) fail($sformatf("%s: %0d store wakes", label, wakes));
    if (lock.valid) fail($sformatf("%s: lock still held after the copy", label));

    // What the line must leave as, by where the mark fell
    unique case (kind)
      CASE_NONE: begin
        op[0] = REQ_WB_KEEP_EXCL;
        poison[0] = '0;
        expect_sent(label, 1, op, poison);
        if (cleans != 1) fail($sformatf("%s: %0d CLEAN updates", label, cleans));
      end
      CASE_BEFORE_READ: begin
        op[0] = REQ_WB_FULL;
        poison[0] = '1;
        expect_sent(label, 1, op, poison);
        if (cleans != 0) fail($sformatf("%s: %0d CLEAN updates of a marked line", label, cleans));
      end
      CASE_ROLLBACK: begin
        // The copy becomes the WB_FULL, and the flush's own one follows it
        op[0] = REQ_WB_FULL;
        poison[0] = '1;
        op[1] = REQ_WB_FULL;
        poison[1] = '1;
        if (sent_list.size() == 1) begin
          expect_sent(label, 1, op, poison);
        end else begin
          expect_sent(label, 2, op, poison);
        end
      end
      CASE_BEFORE_CLEAN, CASE_REQ_STALL: begin
        // The REQ was offered before the mark, and no beat was
        op[0] = REQ_WB_KEEP_EXCL;
        poison[0] = '1;
        op[1] = REQ_WB_FULL;
        poison[1] = '1;
        expect_sent(label, 2, op, poison);
        if (kind == CASE_BEFORE_CLEAN && cleans != 0) begin
          fail($sformatf("%s: %0d CLEAN updates of a marked line", label, cleans));
        end
      end
      CASE_BEATS: begin
        // Beat 0 was offered before the mark
        op[0] = REQ_WB_KEEP_EXCL;
        poison[0] = 8'hf0;
        op[1] = REQ_WB_FULL;
        poison[1] = '1;
        expect_sent(label, 2, op, poison);
      end
      CASE_AFTER, CASE_COMP_MEET: begin
        if (kind == CASE_COMP_MEET && !met) begin
          fail($sformatf("%s: the RSP_COMP did not meet the flush's offer", label));
        end
        op[0] = REQ_WB_KEEP_EXCL;
        poison[0] = '0;
        op[1] = REQ_WB_FULL;
        poison[1] = '1;
        expect_sent(label, 2, op, poison);
      end
      default: ;
    endcase
    if (sent_list.size() != 0) begin
      $display("case %-18s mark %4d: %0d writebacks, first %s poison %h", label,
               (mark_cycle < 0) ? -1 : mark_cycle - taken, sent_list.size(),
               sent_list[0].op.name(), sent_list[0].poison);
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    errors = 0;
    copy_valid = 1'b0;
    copy = '0;
    flush_on = 1'b0;
    flush_valid = 1'b0;
    flush_set = '0;
    flush_way = '0;
    flash = '0;
    req_ready = 1'b1;
    wdat_ready = 1'b1;
    snp_set_lock = '0;
    line_data = '0;
    comp_hold = 0;
    foreach (comp_at[id]) comp_at[id] = -1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int kind = int'(CASE_NONE); kind <= int'(CASE_COMP_MEET); kind++) begin
      run_case(case_e'(kind));
    end

    if (errors == 0) begin
      $display("PASS tb_wb_copy copy_marks (%0d cases)", int'(CASE_COMP_MEET) + 1);
    end else begin
      $display("FAIL tb_wb_copy copy_marks: %0d errors", errors);
    end
    $finish;
  end

endmodule
