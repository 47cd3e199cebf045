// =============================================================================
// tb_mshr_copy.sv : Clean copy engine against line error marks
// =============================================================================

// The testbench reads only the outputs that it checks
// verilator lint_off UNUSEDSIGNAL

module tb_mshr_copy;

  import stv_pkg::*;

  // Cycles from the line read grant to its answer, and from the writeback
  // offer to its acceptance
  localparam int unsigned ReadDelay = 2;
  localparam int unsigned AnswerDelay = 3;
  localparam int unsigned AllocDelay = 2;
  localparam int unsigned MaxOffset = 14;
  localparam int unsigned CaseCycles = 40;

  typedef enum int {
    MARK_NONE,
    MARK_OWN,
    MARK_ROLLBACK
  } mark_e;

  // ===========================================================================
  // Clock and checks
  // ===========================================================================

  `include "tb_mshr_base.svh"

  int cases;
  int cancelled;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic                           copy_valid;
  copy_req_t                      copy;
  logic                           copy_ready;
  line_lock_t                     lock;
  set_lock_t      [LockSlots-1:0] snp_set_lock;
  logic                           flush_valid;
  set_t                           flush_set;
  way_t                           flush_way;
  logic           [  Threads-1:0] rollback;
  logic                           line_rd_valid;
  line_read_req_t                 line_rd;
  logic                           line_rd_ready;
  logic                           line_rd_rsp_valid;
  line_read_rsp_t                 line_rd_rsp;
  logic                           wb_alloc_valid;
  wb_alloc_t                      wb_alloc;
  logic                           wb_alloc_ready;
  logic                           clean_valid;
  line_update_t                   clean;
  logic                           store_wake;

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
      .rollback_i         (rollback),
      .line_rd_valid_o    (line_rd_valid),
      .line_rd_o          (line_rd),
      .line_rd_ready_i    (line_rd_ready),
      .line_rd_rsp_valid_i(line_rd_rsp_valid),
      .line_rd_rsp_i      (line_rd_rsp),
      .wb_alloc_valid_o   (wb_alloc_valid),
      .wb_alloc_o         (wb_alloc),
      .wb_alloc_ready_i   (wb_alloc_ready),
      .clean_valid_o      (clean_valid),
      .clean_o            (clean),
      .clean_ready_i      (1'b1),
      .store_wake_o       (store_wake)
  );

  assign snp_set_lock = '0;

  // ===========================================================================
  // Data array and writeback buffer models
  // ===========================================================================

  int read_wait;
  int answer_wait;
  int alloc_wait;
  bit reading;

  always_comb begin
    line_rd_ready = line_rd_valid && read_wait >= int'(ReadDelay);
    wb_alloc_ready = wb_alloc_valid && alloc_wait >= int'(AllocDelay);
    line_rd_rsp_valid = reading && answer_wait >= int'(AnswerDelay);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      reading <= 1'b0;
      read_wait <= 0;
      answer_wait <= 0;
      alloc_wait <= 0;
    end else begin
      cycle <= cycle + 1;
      read_wait <= (line_rd_valid && !line_rd_ready) ? read_wait + 1 : 0;
      alloc_wait <= (wb_alloc_valid && !wb_alloc_ready) ? alloc_wait + 1 : 0;
      if (line_rd_valid && line_rd_ready) begin
        reading <= 1'b1;
        answer_wait <= 1;
      end else if (line_rd_rsp_valid) begin
        reading <= 1'b0;
      end else if (reading) begin
        answer_wait <= answer_wait + 1;
      end
    end
  end

  // ===========================================================================
  // One copy with a mark at a given offset
  // ===========================================================================

  // Offset 1 is the cycle after the copy is taken. A mark seen up to the cycle
  // of the line read answer cancels the copy. A later one lets the copy be
  // offered as WB_KEEP_EXCL, and one seen by the cycle of its CLEAN update
  // is followed by the line's poisoned WB_FULL.
  task automatic run_case(mark_e mark, int offset);
    int taken;
    int answered;
    int mark_cycle;
    int clean_cycle;
    int allocs;
    int notices;
    int cleans;
    int wakes;
    bit expect_cancel;
    bit expect_notice;
    bit lock_lost;
    line_data_t data;

    copy = '0;
    copy.set = set_t'(5 + offset);
    copy.way = way_t'(offset % 8);
    copy.addr = line_addr_t'(4096) + line_addr_t'(offset);
    data = {16{$urandom()}};
    line_rd_rsp = '0;
    line_rd_rsp.data = data;
    flush_valid = 1'b0;
    flush_set = '0;
    flush_way = '0;
    rollback = '0;

    copy_valid = 1'b1;
    do @(negedge clk); while (!copy_ready);
    taken = cycle;
    @(negedge clk);
    copy_valid = 1'b0;

    answered = -1;
    mark_cycle = taken + offset;
    clean_cycle = -1;
    allocs = 0;
    notices = 0;
    cleans = 0;
    wakes = 0;
    lock_lost = 1'b0;
    for (int c = 1; c < int'(CaseCycles); c++) begin
      if (cycle >= mark_cycle && mark == MARK_OWN) begin
        flush_valid = 1'b1;
        flush_set   = copy.set;
        flush_way   = copy.way;
      end
      if (cycle >= mark_cycle && mark == MARK_ROLLBACK) begin
        flush_valid = 1'b1;
        flush_set = copy.set + 1'b1;
        flush_way = copy.way;
        rollback = (cycle == mark_cycle) ? 2'b01 : 2'b00;
      end
      #1;
      if (line_rd_rsp_valid) answered = cycle;
      if (wb_alloc_valid && wb_alloc_ready && allocs == 0) begin
        allocs++;
        if (wb_alloc.kind != WB_KIND_KEEP_EXCL || wb_alloc.addr != copy.addr || wb_alloc.data != data ||
            wb_alloc.poison != '0) begin
          fail($sformatf(
               "offset %0d: copy of %h offered with the wrong kind, address or data",
               offset,
               copy.addr
               ));
        end
      end else if (wb_alloc_valid && wb_alloc_ready) begin
        notices++;
        if (wb_alloc.kind != WB_KIND_FULL || wb_alloc.addr != copy.addr || wb_alloc.poison != '1) begin
          fail($sformatf(
               "offset %0d: second offer for %h is not a poisoned WB_FULL", offset, copy.addr));
        end
      end
      if (clean_valid) begin
        cleans++;
        clean_cycle = cycle;
      end
      if (store_wake) wakes++;
      if (allocs == 0 && wakes == 0 && !lock.valid) lock_lost = 1'b1;
      @(negedge clk);
    end
    flush_valid = 1'b0;
    rollback = '0;

    // A rollback while another line waits for its flush cancels a copy that
    // has not read its line, and does nothing once the read has answered
    expect_cancel = mark != MARK_NONE && (answered < 0 || mark_cycle <= answered);
    expect_notice = !expect_cancel && mark == MARK_OWN && (clean_cycle < 0 || mark_cycle <= clean_cycle);
    if (answered < 0 && !expect_cancel) begin
      fail($sformatf("offset %0d: the copy never read its line", offset));
    end else if (expect_cancel ? (allocs != 0 || cleans != 0 || notices != 0) :
                 (allocs != 1 || notices != int'(expect_notice) || cleans > 1)) begin
      fail($sformatf(
           "mark %s at offset %0d, read answered at offset %0d: %0d copy offers, %0d WB_FULL offers, %0d CLEAN updates",
           mark.name(),
           offset,
           answered - taken,
           allocs,
           notices,
           cleans
           ));
    end
    if (mark != MARK_NONE && clean_cycle > mark_cycle && mark == MARK_OWN) begin
      fail($sformatf("mark %s at offset %0d: CLEAN update after the mark", mark.name(), offset));
    end
    if (wakes != 1) begin
      fail($sformatf("mark %s at offset %0d: %0d store wakes", mark.name(), offset, wakes));
    end
    if (lock_lost) begin
      fail($sformatf(
           "mark %s at offset %0d: lock dropped before the copy ended", mark.name(), offset));
    end
    if (lock.valid) begin
      fail($sformatf("mark %s at offset %0d: lock still held after the copy", mark.name(), offset));
    end
    cases++;
    cancelled += int'(allocs == 0);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    errors = 0;
    cases = 0;
    cancelled = 0;
    copy_valid = 1'b0;
    copy = '0;
    flush_valid = 1'b0;
    flush_set = '0;
    flush_way = '0;
    rollback = '0;
    line_rd_rsp = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_case(MARK_NONE, 0);
    for (int offset = 1; offset <= int'(MaxOffset); offset++) begin
      run_case(MARK_OWN, offset);
      run_case(MARK_ROLLBACK, offset);
    end

    if (errors == 0) begin
      $display("PASS tb_mshr_copy marked_copy (%0d copies, %0d cancelled)", cases, cancelled);
    end else begin
      $display("FAIL tb_mshr_copy marked_copy: %0d errors", errors);
    end
    $finish;
  end

endmodule
