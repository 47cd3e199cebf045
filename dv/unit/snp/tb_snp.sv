// =============================================================================
// tb_snp.sv : Snoop pipe with signatures and victim buffer
// =============================================================================

// The model updates its tables in place within one edge, and every checker
// counts into one error total.
// verilator lint_off BLKSEQ
// verilator lint_off MULTIDRIVENPROC
// verilator lint_off SYNCASYNCNET
// verilator lint_off UNUSEDSIGNAL
module tb_snp;
  import stv_pkg::*;

`ifdef TB_SNP_FORMAL_CFG
  localparam stv_cfg_t Cfg = StvFormalCfg;
`else
  localparam stv_cfg_t Cfg = StvDefaultCfg;
`endif
  localparam int unsigned Lines = 64;
  localparam int unsigned TimeoutCycles = 2000;
  localparam int unsigned LatencyLimit = 12;
  localparam int unsigned SetBits = set_bits(Cfg);

  // ===========================================================================
  // Clock, reset, random backpressure
  // ===========================================================================

  logic clk;
  logic rst_n;
  int   seed;
  int   errors;
  int   cycle;
  int   ready_percent;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  localparam int unsigned WatchdogCycles = 200000;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_snp: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  function automatic logic chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                            snp_valid;
  fab_snp_t                                        snp;
  logic                                            snp_credit_return;
  logic           [  LookupPorts-1:0]              lookup_valid;
  lookup_req_t    [  LookupPorts-1:0]              lookup_req;
  lookup_rsp_t                                     lookup_rsp;
  vb_lookup_rsp_t [  LookupPorts-1:0]              vb_lookup_rsp;
  logic           [      Threads-1:0]              sig_st_hit;
  logic           [      Threads-1:0]              sig_snp_hit;
  logic                                            wb_lookup_valid;
  line_addr_t                                      wb_lookup_addr;
  logic                                            wb_lookup_hit;
  logic                                            wb_lookup_busy;
  inflight_t      [InflightSlots-1:0]              inflight;
  line_lock_t     [    LockSlots-1:0]              mshr_lock;
  line_lock_t     [    LockSlots-1:0]              snp_lock;
  set_lock_t      [    LockSlots-1:0]              snp_set_lock;
  logic                                            store_wake;
  thread_state_t  [      Threads-1:0]              thread_state;
  flash_t                                          flash;
  logic                                            snp_abort_valid;
  abort_req_t                                      snp_abort;
  logic                                            sig_abort_valid;
  abort_req_t                                      sig_abort;
  logic                                            update_valid;
  line_update_t                                    update;
  logic                                            line_rd_valid;
  line_read_req_t                                  line_rd;
  logic                                            line_rd_ready;
  logic                                            line_rd_rsp_valid;
  line_read_rsp_t                                  line_rd_rsp;
  logic           [  VbReadPorts-1:0]              vb_read_valid;
  line_addr_t     [  VbReadPorts-1:0]              vb_read_addr;
  logic           [  VbReadPorts-1:0]              vb_read_ready;
  logic           [  VbReadPorts-1:0]              vb_read_rsp_valid;
  line_read_rsp_t [  VbReadPorts-1:0]              vb_read_rsp;
  logic                                            wb_read_valid;
  line_addr_t                                      wb_read_addr;
  logic                                            wb_read_rsp_valid;
  wb_search_rsp_t                                  wb_read_rsp;
  logic                                            srsp_valid;
  fab_srsp_t                                       srsp;
  logic                                            srsp_ready;
  logic                                            sdat_valid;
  fab_wdat_t                                       sdat;
  logic                                            sdat_ready;
  logic                                            retry_sent;
  logic                                            sig_insert_valid;
  sig_insert_t                                     sig_insert;
  logic                                            vb_insert_valid;
  vb_insert_t                                      vb_insert;
  logic                                            vb_insert_ready;
  logic                                            vb_drain_valid;
  wb_alloc_t                                       vb_drain;
  logic                                            vb_drain_ready;
  line_addr_t     [  SearchPorts-1:0]              vb_search_addr;
  logic           [  SearchPorts-1:0]              vb_search_hit;
  logic           [  SearchPorts-1:0][Threads-1:0] vb_search_owner;
  logic                                            inject_valid;
  inject_cmd_t                                     inject;
  logic                                            inject_done;
  logic                                            err_valid;
  err_event_t                                      err;

  logic                                            snp_lookup_valid;
  lookup_req_t                                     snp_lookup_req;
  logic                                            snp_vb_read_valid;
  line_addr_t                                      snp_vb_read_addr;
  logic                                            pipe_lookup_valid;
  lookup_req_t                                     pipe_lookup_req;
  logic                                            mshr_vb_read_valid;
  line_addr_t                                      mshr_vb_read_addr;

  // Load port 0 and the MSHR read port are driven by the victim buffer tests
  assign lookup_valid = {snp_lookup_valid, 2'b00, pipe_lookup_valid};
  assign lookup_req = {snp_lookup_req, {2{lookup_req_t'('0)}}, pipe_lookup_req};
  assign vb_read_valid = {snp_vb_read_valid, mshr_vb_read_valid};
  assign vb_read_addr = {snp_vb_read_addr, mshr_vb_read_addr};

  stv_snp #(
      .Cfg(Cfg)
  ) u_snp (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .snp_valid_i        (snp_valid),
      .snp_i              (snp),
      .snp_credit_return_o(snp_credit_return),
      .lookup_valid_o     (snp_lookup_valid),
      .lookup_req_o       (snp_lookup_req),
      .lookup_rsp_i       (lookup_rsp),
      .vb_lookup_rsp_i    (vb_lookup_rsp[LookupSnp]),
      .sig_hit_i          (sig_snp_hit),
      .wb_lookup_valid_o  (wb_lookup_valid),
      .wb_lookup_addr_o   (wb_lookup_addr),
      .wb_lookup_hit_i    (wb_lookup_hit),
      .wb_lookup_busy_i   (wb_lookup_busy),
      .inflight_i         (inflight),
      .mshr_lock_i        (mshr_lock),
      .lock_o             (snp_lock),
      .set_lock_o         (snp_set_lock),
      .store_wake_o       (store_wake),
      .thread_state_i     (thread_state),
      .flash_i            (flash),
      .abort_valid_o      (snp_abort_valid),
      .abort_o            (snp_abort),
      .update_valid_o     (update_valid),
      .update_o           (update),
      .line_rd_valid_o    (line_rd_valid),
      .line_rd_o          (line_rd),
      .line_rd_ready_i    (line_rd_ready),
      .line_rd_rsp_valid_i(line_rd_rsp_valid),
      .line_rd_rsp_i      (line_rd_rsp),
      .vb_read_valid_o    (snp_vb_read_valid),
      .vb_read_addr_o     (snp_vb_read_addr),
      .vb_read_ready_i    (vb_read_ready[VbReadSnp]),
      .vb_read_rsp_valid_i(vb_read_rsp_valid[VbReadSnp]),
      .vb_read_rsp_i      (vb_read_rsp[VbReadSnp]),
      .wb_read_valid_o    (wb_read_valid),
      .wb_read_addr_o     (wb_read_addr),
      .wb_read_rsp_valid_i(wb_read_rsp_valid),
      .wb_read_rsp_i      (wb_read_rsp),
      .srsp_valid_o       (srsp_valid),
      .srsp_o             (srsp),
      .srsp_ready_i       (srsp_ready),
      .sdat_valid_o       (sdat_valid),
      .sdat_o             (sdat),
      .sdat_ready_i       (sdat_ready),
      .retry_sent_o       (retry_sent)
  );

  stv_sig #(
      .Cfg(Cfg)
  ) u_sig (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .lookup_valid_i     (lookup_valid),
      .lookup_req_i       (lookup_req),
      .vb_lookup_rsp_o    (vb_lookup_rsp),
      .sig_st_hit_o       (sig_st_hit),
      .sig_snp_hit_o      (sig_snp_hit),
      .sig_insert_valid_i (sig_insert_valid),
      .sig_insert_i       (sig_insert),
      .txs_insert_valid_i ('0),
      .txs_insert_i       ('0),
      .vb_insert_valid_i  (vb_insert_valid),
      .vb_insert_i        (vb_insert),
      .vb_insert_ready_o  (vb_insert_ready),
      .vb_read_valid_i    (vb_read_valid),
      .vb_read_addr_i     (vb_read_addr),
      .vb_read_owner_i    (1'b0),
      .vb_read_ready_o    (vb_read_ready),
      .vb_read_rsp_valid_o(vb_read_rsp_valid),
      .vb_read_rsp_o      (vb_read_rsp),
      .vb_search_addr_i   (vb_search_addr),
      .vb_search_hit_o    (vb_search_hit),
      .vb_search_owner_o  (vb_search_owner),
      .vb_drain_valid_o   (vb_drain_valid),
      .vb_drain_o         (vb_drain),
      .vb_drain_ready_i   (vb_drain_ready),
      .mshr_lock_i        (mshr_lock),
      .flash_i            (flash),
      .thread_state_i     (thread_state),
      .abort_valid_o      (sig_abort_valid),
      .abort_o            (sig_abort),
      .inject_valid_i     (inject_valid),
      .inject_i           (inject),
      .inject_done_o      (inject_done),
      .err_valid_o        (err_valid),
      .err_o              (err)
  );

  // ===========================================================================
  // Cache model: line table, writeback buffer, thread state
  // ===========================================================================

  typedef struct {
    bit         used;
    line_addr_t addr;
    bit         valid;
    bit         dirty;
    bit         excl;
    bit [1:0]   rd;
    bit [1:0]   wr;
    way_t       way;
    line_data_t data;
    bit         wb_valid;
    bit         wb_superseded;
    line_data_t wb_data;
  } line_t;

  line_t               lines      [  Lines];
  thread_state_t       state_q    [Threads];
  bit            [1:0] rollback_q;
  bit            [1:0] commit_q;

  // Requests the model took, as seen by the checks
  typedef struct {
    int           cycle;
    thread_t      thread;
    abort_cause_e cause;
    bit           signature;
    line_addr_t   addr;
  } abort_log_t;

  abort_log_t abort_log[$];

  function automatic int find_line(line_addr_t addr);
    for (int index = 0; index < Lines; index++) begin
      if (lines[index].used && lines[index].addr == addr) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic line_addr_t line_of(paddr_t addr);
    return addr[PaddrBits-1:OffsetBits];
  endfunction

  function automatic line_data_t pattern(line_addr_t addr, int salt);
    line_data_t data;
    for (int word = 0; word < LineWords; word++) begin
      data[word*WordBits+:WordBits] = {addr[31:0], 24'(salt), 8'(word)};
    end
    return data;
  endfunction

  for (genvar thread = 0; thread < Threads; thread++) begin : gen_state
    assign thread_state[thread] = state_q[thread];
  end
  assign flash.commit   = commit_q;
  assign flash.rollback = rollback_q;

  // Lookup answer for the snoop port, built after this edge's updates
  lookup_rsp_t lookup_rsp_q;
  logic        wb_hit_q;
  logic        wb_busy_q;

  assign lookup_rsp = lookup_rsp_q;
  assign wb_lookup_hit = wb_hit_q;
  assign wb_lookup_busy = wb_busy_q;

  // Abort decisions as the specification states them for stv_abt
  task automatic take_abort(abort_req_t request);
    thread_t thread;
    thread = request.thread;
    if (!state_q[thread].active || state_q[thread].doomed || state_q[thread].seq != request.seq ||
        rollback_q[thread] || commit_q[thread]) begin
      return;
    end
    if ((request.cause == CAUSE_CONFLICT_EXT || request.cause == CAUSE_CONFLICT_SIB) &&
        state_q[thread].escalated && !state_q[thread].window_closed) begin
      if (!state_q[thread].window_open) begin
        state_q[thread].window_open = 1'b1;
      end
      return;
    end
    state_q[thread].doomed = 1'b1;
    rollback_q[thread] = 1'b1;
    abort_log.push_back('{cycle, thread, request.cause, request.signature, request.addr});
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int thread = 0; thread < Threads; thread++) begin
        state_q[thread] = '0;
      end
      rollback_q = '0;
      commit_q   = '0;
      lookup_rsp_q <= '0;
      wb_hit_q     <= 1'b0;
      wb_busy_q    <= 1'b0;
    end else begin
      // Flashes valid in this cycle take effect at this edge
      for (int thread = 0; thread < Threads; thread++) begin
        if (rollback_q[thread] || commit_q[thread]) begin
          for (int index = 0; index < Lines; index++) begin
            if (rollback_q[thread] && lines[index].wr[thread]) begin
              lines[index].valid = 1'b0;
              lines[index].dirty = 1'b0;
              lines[index].rd    = '0;
              lines[index].wr    = '0;
            end
            lines[index].rd[thread] = 1'b0;
            lines[index].wr[thread] = 1'b0;
          end
        end
        if (commit_q[thread]) begin
          state_q[thread].active = 1'b0;
          state_q[thread].escalated = 1'b0;
        end
      end
      rollback_q = '0;
      commit_q   = '0;

      // Snoop state change
      if (update_valid) begin
        int index;
        index = find_line(update.addr);
        if (index < 0 || !lines[index].valid) begin
          $error("update of a line that is not present %h", update.addr);
          errors++;
        end else if (update.kind == UPD_INVALIDATE) begin
          lines[index].valid = 1'b0;
          lines[index].dirty = 1'b0;
          lines[index].rd    = '0;
          lines[index].wr    = '0;
        end else if (update.kind == UPD_DOWNGRADE) begin
          lines[index].excl  = 1'b0;
          lines[index].dirty = 1'b0;
        end else begin
          $error("unexpected update kind %s", update.kind.name());
          errors++;
        end
      end

      // Aborts requested in this cycle
      if (snp_abort_valid) begin
        take_abort(snp_abort);
      end
      if (sig_abort_valid) begin
        take_abort(sig_abort);
      end

      // Answer the lookup issued in this cycle
      lookup_rsp_q <= '0;
      wb_hit_q     <= 1'b0;
      wb_busy_q    <= 1'b0;
      if (lookup_valid[LookupSnp]) begin
        int index;
        index = find_line(lookup_req[LookupSnp].addr);
        if (index >= 0) begin
          lookup_rsp_q.hit         <= lines[index].valid;
          lookup_rsp_q.way         <= lines[index].way;
          lookup_rsp_q.state.valid <= lines[index].valid;
          lookup_rsp_q.state.dirty <= lines[index].dirty;
          lookup_rsp_q.state.excl  <= lines[index].excl;
          lookup_rsp_q.state.rd    <= lines[index].rd;
          lookup_rsp_q.state.wr    <= lines[index].wr;
          wb_hit_q                 <= lines[index].wb_valid && !lines[index].wb_superseded;
          wb_busy_q                <= lines[index].wb_valid;
        end
      end
    end
  end

  // ===========================================================================
  // Data responders and fabric sinks
  // ===========================================================================

  int         line_rd_wait;
  logic       line_rd_busy;
  line_data_t line_rd_data;
  int         wb_rd_wait;
  logic       wb_rd_busy;
  line_addr_t wb_rd_addr;

  logic       line_rd_allow;

  always @(posedge clk) line_rd_allow <= chance(ready_percent);

  assign line_rd_ready = !line_rd_busy && line_rd_allow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_rd_busy      <= 1'b0;
      line_rd_rsp_valid <= 1'b0;
      line_rd_wait      <= 0;
      wb_rd_busy        <= 1'b0;
      wb_read_rsp_valid <= 1'b0;
      wb_rd_wait        <= 0;
    end else begin
      line_rd_rsp_valid <= 1'b0;
      if (line_rd_valid && line_rd_ready) begin
        int index;
        index = find_line(line_rd.addr);
        if (index < 0 || lines[index].way != line_rd.way ||
            line_rd.set != set_t'(line_rd.addr[SetBits-1:0])) begin
          $error("line read of the wrong line %h", line_rd.addr);
          errors++;
        end else begin
          line_rd_data <= lines[index].data;
        end
        line_rd_busy <= 1'b1;
        line_rd_wait <= $urandom_range(1, 5);
      end else if (line_rd_busy) begin
        if (line_rd_wait == 1) begin
          line_rd_busy      <= 1'b0;
          line_rd_rsp_valid <= 1'b1;
        end
        line_rd_wait <= line_rd_wait - 1;
      end

      wb_read_rsp_valid <= 1'b0;
      if (wb_read_valid) begin
        wb_rd_busy <= 1'b1;
        wb_rd_addr <= wb_read_addr;
        wb_rd_wait <= $urandom_range(1, 3);
      end else if (wb_rd_busy) begin
        if (wb_rd_wait == 1) begin
          int index;
          index = find_line(wb_rd_addr);
          wb_rd_busy <= 1'b0;
          wb_read_rsp_valid <= 1'b1;
          wb_read_rsp.hit <= index >= 0 && lines[index].wb_valid && !lines[index].wb_superseded;
          wb_read_rsp.data_valid <= 1'b1;
          wb_read_rsp.data <= (index >= 0) ? lines[index].wb_data : '0;
          wb_read_rsp.poison <= '0;
        end
        wb_rd_wait <= wb_rd_wait - 1;
      end
    end
  end

  assign line_rd_rsp.data = line_rd_data;
  assign line_rd_rsp.poison = '0;
  assign line_rd_rsp.corrected = '0;

  // Snoop answers as the fabric sees them
  typedef struct {
    bit           answered;
    fab_srsp_op_e op;
    int           beats;
    line_data_t   data;
    line_mask_t   poison;
    int           accept_cycle;
  } answer_t;

  answer_t answers        [64];
  int      credits;
  int      credit_returns;

  always @(posedge clk) begin
    srsp_ready <= chance(ready_percent);
    sdat_ready <= chance(ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (srsp_valid && srsp_ready) begin
        if (answers[srsp.id].answered) begin
          $error("second SRSP for snoop %0d", srsp.id);
          errors++;
        end
        answers[srsp.id].answered = 1'b1;
        answers[srsp.id].op = srsp.op;
      end
      if (sdat_valid && sdat_ready) begin
        int id;
        id = int'(sdat.id);
        if (!sdat.snoop || !answers[id].answered || answers[id].op != SRSP_ACK_DATA ||
            sdat.beat != answers[id].beats[0]) begin
          $error("unexpected snoop data beat for %0d", id);
          errors++;
        end
        answers[id].data[sdat.beat*FabDataBits+:FabDataBits] = sdat.data;
        answers[id].poison[sdat.beat*FabBeatWords+:FabBeatWords] = sdat.poison;
        answers[id].beats++;
      end
      if (snp_credit_return) begin
        credits++;
        credit_returns++;
      end
    end
  end

  // Every lock release wakes parked stores, and the set lock follows the lock.
  // The set lock rises from the snoop's lookup cycle and judges the MSHR locks
  // of the cycle before.
  int wakes;
  line_lock_t [LockSlots-1:0] mshr_lock_last;

  always @(posedge clk) begin
    if (rst_n) begin
      if (store_wake) wakes++;
      for (int slot = 0; slot < LockSlots; slot++) begin
        bit mshr_in_set;
        bit looking;
        mshr_in_set = 1'b0;
        for (int lock = 0; lock < LockSlots; lock++) begin
          if (mshr_lock_last[lock].valid &&
              mshr_lock_last[lock].addr[SetBits-1:0] == snp_set_lock[slot].set) begin
            mshr_in_set = 1'b1;
          end
        end
        looking = lookup_valid[LookupSnp] &&
            lookup_req[LookupSnp].addr[SetBits-1:0] == snp_set_lock[slot].set;
        if ((snp_set_lock[slot].valid && !snp_lock[slot].valid && !looking) ||
            (snp_lock[slot].valid && !mshr_in_set && !snp_set_lock[slot].valid) ||
            (snp_lock[slot].valid &&
             snp_set_lock[slot].set != set_t'(snp_lock[slot].addr[SetBits-1:0]))) begin
          $error("set lock %0d does not follow its line lock", slot);
          errors++;
        end
      end
    end
    mshr_lock_last <= mshr_lock;
  end

  // Lines handed to the writeback buffer by the drain
  line_addr_t drained_lines[$];

  always @(posedge clk) begin
    if (rst_n && vb_drain_valid && vb_drain_ready) begin
      drained_lines.push_back(vb_drain.addr);
    end
  end

  // ===========================================================================
  // Stimulus tasks
  // ===========================================================================

  int next_id;

  task automatic idle(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic clear_model();
    for (int index = 0; index < Lines; index++) begin
      lines[index] = '{default: '0};
    end
    abort_log.delete();
  endtask

  task automatic add_line(int index, paddr_t addr, bit valid, bit dirty, bit excl, bit [1:0] rd,
                          bit [1:0] wr);
    lines[index].used  = 1'b1;
    lines[index].addr  = line_of(addr);
    lines[index].valid = valid;
    lines[index].dirty = dirty;
    lines[index].excl  = excl;
    lines[index].rd    = rd;
    lines[index].wr    = wr;
    lines[index].way   = way_t'(index);
    lines[index].data  = pattern(line_of(addr), index + 1);
  endtask

  task automatic begin_tx(int thread, bit escalated);
    @(negedge clk);
    state_q[thread].active = 1'b1;
    state_q[thread].doomed = 1'b0;
    state_q[thread].escalated = escalated;
    state_q[thread].window_open = 1'b0;
    state_q[thread].window_closed = 1'b0;
    state_q[thread].depth = 4'd1;
    state_q[thread].seq = state_q[thread].seq + 1'b1;
  endtask

  task automatic end_tx(int thread);
    @(negedge clk);
    state_q[thread] = '{seq: state_q[thread].seq, default: '0};
  endtask

  // Presents one snoop at the next edge and returns its id
  task automatic send_snoop(fab_snp_op_e op, paddr_t addr, output int id);
    while (credits == 0) @(posedge clk);
    @(negedge clk);
    id = next_id;
    next_id = (next_id + 1) % 64;
    answers[id] = '{
        answered: 1'b0,
        op: SRSP_ACK,
        beats: 0,
        data: '0,
        poison: '0,
        accept_cycle: 0
    };
    answers[id].accept_cycle = cycle;
    credits--;
    snp_valid = 1'b1;
    snp.op = op;
    snp.id = snoop_id_t'(id);
    snp.addr = line_of(addr);
    @(negedge clk);
    snp_valid = 1'b0;
  endtask

  task automatic wait_answer(int id);
    int waited;
    waited = 0;
    while (!(answers[id].answered &&
             (answers[id].op != SRSP_ACK_DATA || answers[id].beats == 2))) begin
      @(posedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        $error("snoop %0d never answered", id);
        errors++;
        return;
      end
    end
  endtask

  task automatic expect_answer(string name, int id, fab_srsp_op_e op, line_data_t data);
    if (answers[id].op != op) begin
      $error("%s: SRSP %s, expected %s", name, answers[id].op.name(), op.name());
      errors++;
    end
    if (op == SRSP_ACK_DATA && answers[id].data != data) begin
      $error("%s: snoop data differs", name);
      errors++;
    end
  endtask

  task automatic expect_aborts(string name, int count);
    if (abort_log.size() != count) begin
      $error("%s: %0d aborts, expected %0d", name, abort_log.size(), count);
      errors++;
    end
  endtask

  task automatic expect_abort(string name, int position, thread_t thread, abort_cause_e cause,
                              paddr_t addr, bit signature, int accept_cycle);
    if (abort_log.size() <= position) begin
      $error("%s: abort %0d missing", name, position);
      errors++;
      return;
    end
    if (abort_log[position].thread != thread || abort_log[position].cause != cause ||
        abort_log[position].signature != signature) begin
      $error("%s: abort thread %0d cause %s signature %0d", name, abort_log[position].thread,
             abort_log[position].cause.name(), abort_log[position].signature);
      errors++;
    end
    if (cause == CAUSE_CONFLICT_EXT && abort_log[position].addr != line_of(addr)) begin
      $error("%s: conflict address %h", name, abort_log[position].addr);
      errors++;
    end
    // The notification is registered one cycle after the request
    if (accept_cycle >= 0 && abort_log[position].cycle + 1 - accept_cycle > LatencyLimit) begin
      $error("%s: abort notification %0d cycles after accept", name,
             abort_log[position].cycle + 1 - accept_cycle);
      errors++;
    end
  endtask

  task automatic expect_line(string name, int index, bit valid, bit excl, bit dirty);
    if (lines[index].valid != valid ||
        (valid && (lines[index].excl != excl || lines[index].dirty != dirty))) begin
      $error("%s: line valid %0d excl %0d dirty %0d", name, lines[index].valid, lines[index].excl,
             lines[index].dirty);
      errors++;
    end
  endtask

  task automatic vb_put(thread_t owner, paddr_t addr, line_data_t data);
    @(negedge clk);
    vb_insert_valid  = 1'b1;
    vb_insert.owner  = owner;
    vb_insert.addr   = line_of(addr);
    vb_insert.data   = data;
    vb_insert.poison = '0;
    @(posedge clk);
    while (!vb_insert_ready) @(posedge clk);
    @(negedge clk);
    vb_insert_valid = 1'b0;
  endtask

  task automatic sig_put(bit [1:0] threads, paddr_t addr);
    @(negedge clk);
    sig_insert_valid  = 1'b1;
    sig_insert.thread = threads;
    sig_insert.addr   = line_of(addr);
    @(negedge clk);
    sig_insert_valid = 1'b0;
  endtask

  task automatic commit(int thread);
    @(negedge clk);
    commit_q[thread] = 1'b1;
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  localparam paddr_t AddrA = 44'h0_8000_1040;
  localparam paddr_t AddrB = 44'h0_8000_2000;
  localparam paddr_t AddrC = 44'h0_8000_3080;
  localparam paddr_t AddrD = 44'h0_8000_40C0;

  task automatic test_absent();
    int id;
    clear_model();
    send_snoop(SNP_INV, AddrC, id);
    wait_answer(id);
    expect_answer("absent", id, SRSP_ACK, '0);
    expect_aborts("absent", 0);
  endtask

  // The example of the requirement: a tracked load of A, a store to B, then
  // an invalidate of A aborts thread 0 with CONFLICT_EXT at A.
  task automatic test_example();
    int id;
    clear_model();
    begin_tx(0, 1'b0);
    add_line(0, AddrA, 1'b1, 1'b0, 1'b1, 2'b01, 2'b00);
    add_line(1, AddrB, 1'b1, 1'b1, 1'b1, 2'b00, 2'b01);
    send_snoop(SNP_INV, AddrA, id);
    wait_answer(id);
    expect_answer("example", id, SRSP_ACK, '0);
    expect_aborts("example", 1);
    expect_abort("example", 0, 1'b0, CAUSE_CONFLICT_EXT, AddrA, 1'b0, answers[id].accept_cycle);
    expect_line("example A", 0, 1'b0, 1'b0, 1'b0);
    expect_line("example B", 1, 1'b0, 1'b0, 1'b0);
    end_tx(0);
  endtask

  task automatic test_shared_read_set();
    int id;
    clear_model();
    begin_tx(1, 1'b0);
    add_line(0, AddrA, 1'b1, 1'b0, 1'b1, 2'b10, 2'b00);
    send_snoop(SNP_SHARED, AddrA, id);
    wait_answer(id);
    expect_answer("shared R", id, SRSP_ACK, '0);
    expect_aborts("shared R", 0);
    expect_line("shared R", 0, 1'b1, 1'b0, 1'b0);
    if (lines[0].rd != 2'b10) begin
      $error("shared R: read set lost");
      errors++;
    end
    end_tx(1);
  endtask

  task automatic test_shared_write_set();
    int id;
    clear_model();
    begin_tx(1, 1'b0);
    add_line(2, AddrB, 1'b1, 1'b1, 1'b1, 2'b00, 2'b10);
    send_snoop(SNP_SHARED, AddrB, id);
    wait_answer(id);
    expect_answer("shared W", id, SRSP_ACK, '0);
    expect_aborts("shared W", 1);
    expect_abort("shared W", 0, 1'b1, CAUSE_CONFLICT_EXT, AddrB, 1'b0, answers[id].accept_cycle);
    expect_line("shared W", 2, 1'b0, 1'b0, 1'b0);
    end_tx(1);
  endtask

  task automatic test_dirty(fab_snp_op_e op);
    int id;
    string name;
    name = (op == SNP_INV) ? "dirty inv" : "dirty shared";
    clear_model();
    add_line(3, AddrC, 1'b1, 1'b1, 1'b1, 2'b00, 2'b00);
    send_snoop(op, AddrC, id);
    wait_answer(id);
    expect_answer(name, id, SRSP_ACK_DATA, lines[3].data);
    expect_aborts(name, 0);
    expect_line(name, 3, op == SNP_SHARED, 1'b0, 1'b0);
  endtask

  // Cycles from snoop accept to a signature abort decided at lookup
  int signature_abort_cycles;

  task automatic test_signature();
    int id;
    clear_model();
    begin_tx(0, 1'b0);
    sig_put(2'b01, AddrD);
    send_snoop(SNP_INV, AddrD, id);
    wait_answer(id);
    expect_answer("signature", id, SRSP_ACK, '0);
    expect_aborts("signature", 1);
    expect_abort("signature", 0, 1'b0, CAUSE_CONFLICT_EXT, AddrD, 1'b1, answers[id].accept_cycle);
    if (abort_log.size() == 1) begin
      signature_abort_cycles = abort_log[0].cycle - answers[id].accept_cycle;
    end
    end_tx(0);

    // Cleared by the rollback, so the next snoop finds nothing
    clear_model();
    begin_tx(0, 1'b0);
    send_snoop(SNP_INV, AddrD, id);
    wait_answer(id);
    expect_aborts("signature cleared", 0);
    end_tx(0);
  endtask

  // A read-set insert arrives in the cycle of the snoop's signature test
  // (lead 0) or in the cycle before (lead 1), so it has just entered the
  // signature's insert register or still waits there when the snoop decides.
  // The snoop must find the conflict either way. An idle queue tests a snoop
  // in the cycle after it is presented.
  task automatic test_signature_held_insert(int lead);
    int    id;
    bit    [1:0] tested;
    string name;
    name = $sformatf("signature held insert lead %0d", lead);
    clear_model();
    begin_tx(0, 1'b0);
    fork
      send_snoop(SNP_INV, AddrD, id);
      begin
        @(negedge clk);
        if (lead == 0) @(negedge clk);
        sig_insert_valid  = 1'b1;
        sig_insert.thread = 2'b01;
        sig_insert.addr   = line_of(AddrD);
        tested[0]         = u_snp.lookup_issue && snp_lookup_req.addr == line_of(AddrD);
        @(negedge clk);
        sig_insert_valid = 1'b0;
        tested[1]        = u_snp.lookup_issue && snp_lookup_req.addr == line_of(AddrD);
      end
    join
    if (tested != ((lead == 0) ? 2'b01 : 2'b10)) begin
      $error("%s: snoop tested the signature in cycles %b of the insert", name, tested);
      errors++;
    end
    wait_answer(id);
    expect_answer(name, id, SRSP_ACK, '0);
    expect_aborts(name, 1);
    expect_abort(name, 0, 1'b0, CAUSE_CONFLICT_EXT, AddrD, 1'b1, answers[id].accept_cycle);
    // The plan stage tests the signature again, so a conflict missed at
    // lookup still aborts, but later
    if (abort_log.size() == 1 &&
        abort_log[0].cycle - answers[id].accept_cycle != signature_abort_cycles) begin
      $error("%s: abort %0d cycles after accept, %0d when decided at lookup", name,
             abort_log[0].cycle - answers[id].accept_cycle, signature_abort_cycles);
      errors++;
    end
    end_tx(0);
  endtask

  task automatic test_victim_speculative();
    int id;
    clear_model();
    begin_tx(0, 1'b0);
    vb_put(1'b0, AddrB, pattern(line_of(AddrB), 77));
    send_snoop(SNP_SHARED, AddrB, id);
    wait_answer(id);
    expect_answer("victim speculative", id, SRSP_ACK, '0);
    expect_aborts("victim speculative", 1);
    expect_abort("victim speculative", 0, 1'b0, CAUSE_CONFLICT_EXT, AddrB, 1'b0,
                 answers[id].accept_cycle);
    end_tx(0);
  endtask

  task automatic test_victim_committed();
    int id;
    line_data_t data;
    clear_model();
    begin_tx(1, 1'b0);
    data = pattern(line_of(AddrC), 99);
    vb_put(1'b1, AddrC, data);
    commit(1);
    idle(2);
    send_snoop(SNP_INV, AddrC, id);
    wait_answer(id);
    expect_answer("victim committed", id, SRSP_ACK_DATA, data);
    expect_aborts("victim committed", 0);

    // The read freed the entry
    send_snoop(SNP_INV, AddrC, id);
    wait_answer(id);
    expect_answer("victim freed", id, SRSP_ACK, '0);
  endtask

  task automatic test_writeback();
    int id;
    clear_model();
    lines[4].used = 1'b1;
    lines[4].addr = line_of(AddrD);
    lines[4].wb_valid = 1'b1;
    lines[4].wb_data = pattern(line_of(AddrD), 5);
    send_snoop(SNP_SHARED, AddrD, id);
    wait_answer(id);
    expect_answer("writeback", id, SRSP_ACK_DATA, lines[4].wb_data);

    // A clean L1 copy with a writeback in flight answers with the L1 line
    add_line(4, AddrD, 1'b1, 1'b0, 1'b1, 2'b00, 2'b00);
    lines[4].wb_valid = 1'b1;
    lines[4].wb_data  = pattern(line_of(AddrD), 6);
    send_snoop(SNP_INV, AddrD, id);
    wait_answer(id);
    expect_answer("clean with writeback", id, SRSP_ACK_DATA, lines[4].data);
    expect_line("clean with writeback", 4, 1'b0, 1'b0, 1'b0);
  endtask

  // A clean copy superseded by a later store into the line. While the copy
  // is in flight the line answers with its own data in every state, and once
  // the line is gone the copy itself gives no data.
  task automatic test_superseded_writeback();
    int id;
    clear_model();
    add_line(5, AddrA, 1'b1, 1'b1, 1'b1, 2'b00, 2'b00);
    lines[5].wb_valid      = 1'b1;
    lines[5].wb_superseded = 1'b1;
    lines[5].wb_data       = pattern(line_of(AddrA), 7);

    // Modified, then shared clean
    send_snoop(SNP_SHARED, AddrA, id);
    wait_answer(id);
    expect_answer("superseded modified", id, SRSP_ACK_DATA, lines[5].data);
    expect_line("superseded modified", 5, 1'b1, 1'b0, 1'b0);

    send_snoop(SNP_INV, AddrA, id);
    wait_answer(id);
    expect_answer("superseded shared", id, SRSP_ACK_DATA, lines[5].data);
    expect_line("superseded shared", 5, 1'b0, 1'b0, 1'b0);

    send_snoop(SNP_INV, AddrA, id);
    wait_answer(id);
    expect_answer("superseded only", id, SRSP_ACK, '0);

    // Exclusive clean
    add_line(5, AddrA, 1'b1, 1'b0, 1'b1, 2'b00, 2'b00);
    send_snoop(SNP_SHARED, AddrA, id);
    wait_answer(id);
    expect_answer("superseded exclusive", id, SRSP_ACK_DATA, lines[5].data);
    expect_line("superseded exclusive", 5, 1'b1, 1'b0, 1'b0);

    // Shared clean in a read set, which the invalidate aborts
    begin_tx(1, 1'b0);
    add_line(5, AddrA, 1'b1, 1'b0, 1'b0, 2'b10, 2'b00);
    send_snoop(SNP_INV, AddrA, id);
    wait_answer(id);
    expect_answer("superseded read set", id, SRSP_ACK_DATA, lines[5].data);
    expect_aborts("superseded read set", 1);
    expect_line("superseded read set", 5, 1'b0, 1'b0, 1'b0);
    end_tx(1);
  endtask

  task automatic test_escalated(bit window_closed);
    int id;
    int retries;
    string name;
    name = window_closed ? "escalated closed" : "escalated open";
    clear_model();
    begin_tx(0, 1'b1);
    state_q[0].window_closed = window_closed;
    add_line(5, AddrA, 1'b1, 1'b1, 1'b1, 2'b00, 2'b01);
    retries = 0;
    fork
      begin
        send_snoop(SNP_INV, AddrA, id);
        wait_answer(id);
      end
      begin
        repeat (40) begin
          @(posedge clk);
          if (retry_sent) retries++;
        end
      end
    join
    if (window_closed) begin
      expect_answer(name, id, SRSP_ACK, '0);
      expect_aborts(name, 1);
      expect_line(name, 5, 1'b0, 1'b0, 1'b0);
    end else begin
      expect_answer(name, id, SRSP_RETRY, '0);
      expect_aborts(name, 0);
      expect_line(name, 5, 1'b1, 1'b1, 1'b1);
      if (!state_q[0].window_open) begin
        $error("%s: window not opened", name);
        errors++;
      end
    end
    if (retries != (window_closed ? 0 : 1)) begin
      $error("%s: %0d retry pulses", name, retries);
      errors++;
    end
    end_tx(0);
  endtask

  task automatic test_inflight();
    int id;
    clear_model();
    begin_tx(1, 1'b0);
    add_line(6, AddrB, 1'b1, 1'b0, 1'b1, 2'b00, 2'b00);
    // The tracked load is in T+1 while the snoop looks up
    send_snoop(SNP_INV, AddrB, id);
    inflight[InflightLd0T1] = '{
        valid: 1'b1,
        addr: line_of(AddrB),
        thread: 1'b1,
        tracked: 1'b1,
        store: 1'b0
    };
    @(negedge clk);
    inflight[InflightLd0T1] = '0;
    wait_answer(id);
    expect_aborts("inflight", 1);
    expect_abort("inflight", 0, 1'b1, CAUSE_CONFLICT_EXT, AddrB, 1'b0, answers[id].accept_cycle);
    end_tx(1);
  endtask

  task automatic test_both_threads();
    int id;
    clear_model();
    begin_tx(0, 1'b0);
    begin_tx(1, 1'b0);
    add_line(7, AddrC, 1'b1, 1'b0, 1'b0, 2'b11, 2'b00);
    send_snoop(SNP_INV, AddrC, id);
    wait_answer(id);
    expect_answer("both threads", id, SRSP_ACK, '0);
    expect_aborts("both threads", 2);
    if (abort_log.size() == 2 && abort_log[0].thread == abort_log[1].thread) begin
      $error("both threads: one thread aborted twice");
      errors++;
    end
    expect_abort("both threads", 0, abort_log[0].thread, CAUSE_CONFLICT_EXT, AddrC, 1'b0,
                 answers[id].accept_cycle);
    expect_abort("both threads", 1, abort_log[1].thread, CAUSE_CONFLICT_EXT, AddrC, 1'b0,
                 answers[id].accept_cycle);
    end_tx(0);
    end_tx(1);
  endtask

  // Commit at the edge of the decision: no abort, the committed data leaves
  task automatic test_commit_race();
    int id;
    clear_model();
    begin_tx(0, 1'b0);
    add_line(8, AddrD, 1'b1, 1'b1, 1'b1, 2'b00, 2'b01);
    // The flash is valid in the decision cycle, one cycle after the lookup
    send_snoop(SNP_INV, AddrD, id);
    @(negedge clk);
    commit_q[0] = 1'b1;
    wait_answer(id);
    expect_aborts("commit race", 0);
    expect_answer("commit race", id, SRSP_ACK_DATA, lines[8].data);
    expect_line("commit race", 8, 1'b0, 1'b0, 1'b0);
  endtask

  // The action waits while the line is locked by a copy or eviction
  task automatic test_mshr_lock();
    int id;
    clear_model();
    add_line(9, AddrA, 1'b1, 1'b1, 1'b1, 2'b00, 2'b00);
    @(negedge clk);
    mshr_lock[0] = '{valid: 1'b1, addr: line_of(AddrA)};
    send_snoop(SNP_INV, AddrA, id);
    idle(20);
    if (answers[id].answered) begin
      $error("mshr lock: answered under the lock");
      errors++;
    end
    if (!snp_lock[0].valid && !snp_lock[1].valid && !snp_lock[2].valid && !snp_lock[3].valid) begin
      $error("mshr lock: snoop holds no lock while waiting");
      errors++;
    end
    // The set is left free, so the locked operation can finish
    for (int slot = 0; slot < LockSlots; slot++) begin
      if (snp_set_lock[slot].valid) begin
        $error("mshr lock: set lock held against the locked line");
        errors++;
      end
    end
    @(negedge clk);
    mshr_lock[0] = '0;
    wait_answer(id);
    expect_answer("mshr lock", id, SRSP_ACK_DATA, lines[9].data);

    // A lock on another line of the set does not hold the action
    add_line(9, AddrA, 1'b1, 1'b1, 1'b1, 2'b00, 2'b00);
    @(negedge clk);
    mshr_lock[1] = '{valid: 1'b1, addr: line_of(AddrA) ^ (38'd1 << SetBits)};
    send_snoop(SNP_INV, AddrA, id);
    wait_answer(id);
    expect_answer("mshr lock other line", id, SRSP_ACK_DATA, lines[9].data);
    @(negedge clk);
    mshr_lock[1] = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Lock edges
  // ---------------------------------------------------------------------------

  // An MSHR lock on slot 3, held from edge_from to edge_to (exclusive), on
  // the line edge_line, and the snoop lookups of that line
  bit         edge_on;
  int         edge_from;
  int         edge_to;
  line_addr_t edge_line;
  int         edge_last_lookup;
  int         edge_set_lookup;

  function automatic bit edge_locked(int at);
    return edge_on && at >= edge_from && at < edge_to;
  endfunction

  always @(negedge clk) begin
    if (edge_on) begin
      mshr_lock[3] = edge_locked(cycle) ? '{valid: 1'b1, addr: edge_line} : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && edge_on) begin
      if (lookup_valid[LookupSnp] && lookup_req[LookupSnp].addr == line_of(AddrA)) begin
        edge_last_lookup = cycle;
      end
      // The set lock rises in the first lookup cycle
      if (edge_set_lookup == cycle) begin
        bit held;
        held = 1'b0;
        for (int slot = 0; slot < LockSlots; slot++) begin
          held |= snp_set_lock[slot].valid &&
              snp_set_lock[slot].set == set_t'(line_of(AddrA) & ((1 << SetBits) - 1));
        end
        if (!held && !edge_locked(cycle - 1)) begin
          $error("lock edges: no set lock in the lookup cycle %0d", cycle);
          errors++;
        end
      end
      // The plan lookup and its answer cycle see no lock on the line
      if (srsp_valid && srsp_ready && srsp.op != SRSP_RETRY && edge_line == line_of(
              AddrA
          ) && (edge_locked(
              edge_last_lookup
          ) || edge_locked(
              edge_last_lookup + 1
          ))) begin
        $error("lock edges: plan lookup in cycle %0d met the MSHR lock of %0d to %0d",
               edge_last_lookup, edge_from, edge_to);
        errors++;
      end
    end
  end

  // A snoop arrives in the cycle the lock rises, in the cycles around it and
  // in the cycle the lock drops. The lock is on the snooped line, or on
  // another line of its set.
  task automatic test_mshr_lock_edges();
    int id;
    int arrival;
    clear_model();
    for (int same = 1; same >= 0; same--) begin
      for (int rise = -2; rise <= 7; rise++) begin
        for (int hold = 1; hold <= 6; hold += (hold == 1) ? 1 : 4) begin
          add_line(9, AddrA, 1'b1, 1'b1, 1'b1, 2'b00, 2'b00);
          idle(2);
          @(negedge clk);
          // send_snoop presents the snoop from the next negedge
          arrival          = cycle + 1;
          edge_line        = same ? line_of(AddrA) : line_of(AddrA) ^ (38'd1 << SetBits);
          edge_from        = arrival + rise;
          edge_to          = arrival + rise + hold;
          edge_last_lookup = -10;
          edge_set_lookup  = arrival + 1;
          edge_on          = 1'b1;
          send_snoop(SNP_INV, AddrA, id);
          wait_answer(id);
          if (same && rise <= 4 && hold > 0 && answers[id].answered &&
              edge_last_lookup < edge_to) begin
            $error("lock edges: rise %0d hold %0d planned in cycle %0d, before the release in %0d",
                   rise, hold, edge_last_lookup, edge_to);
            errors++;
          end
          expect_answer($sformatf("lock edges same %0d rise %0d hold %0d", same, rise, hold), id,
                        SRSP_ACK_DATA, lines[9].data);
          expect_line("lock edges", 9, 1'b0, 1'b0, 1'b0);
          while (edge_locked(cycle)) @(negedge clk);
          @(negedge clk);
          edge_on      = 1'b0;
          mshr_lock[3] = '0;
        end
      end
    end
  endtask

  // Four snoops back to back, each conflicting with a one-line write set
  task automatic test_burst();
    int ids[4];
    paddr_t addrs[4];
    clear_model();
    begin_tx(0, 1'b0);
    begin_tx(1, 1'b0);
    addrs = '{AddrA, AddrB, AddrC, AddrD};
    add_line(10, AddrA, 1'b1, 1'b1, 1'b1, 2'b00, 2'b01);
    add_line(11, AddrB, 1'b1, 1'b0, 1'b1, 2'b00, 2'b00);
    add_line(12, AddrC, 1'b1, 1'b1, 1'b1, 2'b00, 2'b10);
    add_line(13, AddrD, 1'b1, 1'b1, 1'b1, 2'b00, 2'b00);
    for (int index = 0; index < 4; index++) begin
      send_snoop(SNP_INV, addrs[index], ids[index]);
    end
    for (int index = 0; index < 4; index++) begin
      wait_answer(ids[index]);
    end
    expect_aborts("burst", 2);
    expect_abort("burst", 0, 1'b0, CAUSE_CONFLICT_EXT, AddrA, 1'b0, answers[ids[0]].accept_cycle);
    expect_abort("burst", 1, 1'b1, CAUSE_CONFLICT_EXT, AddrC, 1'b0, answers[ids[2]].accept_cycle);
    expect_answer("burst A", ids[0], SRSP_ACK, '0);
    expect_answer("burst B", ids[1], SRSP_ACK, '0);
    expect_answer("burst C", ids[2], SRSP_ACK, '0);
    expect_answer("burst D", ids[3], SRSP_ACK_DATA, lines[13].data);
    end_tx(0);
    end_tx(1);
  endtask

  // ===========================================================================
  // Signature and victim buffer tests
  // ===========================================================================

  // Flip one bit of a signature word: both threads abort with TXS_PARITY
  task automatic test_signature_parity();
    int events;
    clear_model();
    begin_tx(0, 1'b0);
    begin_tx(1, 1'b0);
    @(negedge clk);
    inject_valid = 1'b1;
    inject = '{target: INJ_SIG, copies: 4'hF, bits: 2'b01, pos0: 7'd5, pos1: 7'd0};
    sig_put(2'b10, AddrB);
    repeat (4) if (!inject_done) @(negedge clk);
    inject_valid = 1'b0;
    events = 0;
    repeat (10) begin
      @(posedge clk);
      if (err_valid && err.cls == ERR_SIG_PARITY) events++;
    end
    expect_aborts("signature parity", 2);
    if (abort_log.size() == 2 && (abort_log[0].cause != CAUSE_TXS_PARITY ||
                                  abort_log[1].cause != CAUSE_TXS_PARITY)) begin
      $error("signature parity: wrong causes");
      errors++;
    end
    if (events != 1) begin
      $error("signature parity: %0d error events", events);
      errors++;
    end
    end_tx(0);
    end_tx(1);
  endtask

  // Single-bit injection is corrected, a double-bit one is poisoned
  task automatic test_victim_ecc(bit double);
    int id;
    int ce_events;
    int ue_events;
    line_data_t data;
    string name;
    name = double ? "victim double" : "victim single";
    clear_model();
    begin_tx(0, 1'b0);
    data = pattern(line_of(AddrA), double ? 31 : 32);
    @(negedge clk);
    inject_valid = 1'b1;
    inject = '{
        target: INJ_VB,
        copies: 4'hF,
        bits: double ? 2'b11 : 2'b01,
        pos0: 7'd3,
        pos1: 7'd40
    };
    vb_put(1'b0, AddrA, data);
    inject_valid = 1'b0;
    commit(0);
    idle(2);
    ce_events = 0;
    ue_events = 0;
    fork
      begin
        send_snoop(SNP_SHARED, AddrA, id);
        wait_answer(id);
      end
      repeat (40) begin
        @(posedge clk);
        if (err_valid && err.cls == ERR_DATA_CE) ce_events++;
        if (err_valid && err.cls == ERR_VB_UE) ue_events++;
      end
    join
    // The drain may read the line first, and each read reports the error.
    // Word 0 of a poisoned line carries no defined data
    expect_answer(name, id, SRSP_ACK_DATA,
                  double ? {data[LineBits-1:WordBits], answers[id].data[WordBits-1:0]} : data);
    if (double) begin
      if (answers[id].poison != 8'h01 || ue_events == 0) begin
        $error("%s: poison %b, %0d UE events", name, answers[id].poison, ue_events);
        errors++;
      end
    end else if (answers[id].poison != '0 || ce_events == 0) begin
      $error("%s: poison %b, %0d CE events", name, answers[id].poison, ce_events);
      errors++;
    end
  endtask

  // A full buffer of speculative lines aborts the evicting owner
  task automatic test_capacity();
    int waited;
    clear_model();
    begin_tx(0, 1'b0);
    for (int entry = 0; entry < Cfg.VictimEntries; entry++) begin
      vb_put(1'b0, 44'h1_0000_0000 + paddr_t'(entry * LineBytes), '0);
    end
    @(negedge clk);
    vb_insert_valid = 1'b1;
    vb_insert.owner = 1'b0;
    vb_insert.addr = line_of(44'h2_0000_0000);
    waited = 0;
    @(posedge clk);
    while (!vb_insert_ready && waited < 10) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    vb_insert_valid = 1'b0;
    expect_aborts("capacity", 1);
    if (abort_log.size() == 1 && abort_log[0].cause != CAUSE_CAPACITY) begin
      $error("capacity: cause %s", abort_log[0].cause.name());
      errors++;
    end
    // The rollback freed every entry, so the insert went in
    if (waited >= 10) begin
      $error("capacity: insert still refused after the rollback");
      errors++;
    end
    end_tx(0);

    // The insert taken after the rollback is speculative, so free it
    @(negedge clk);
    rollback_q[0] = 1'b1;
    idle(2);
  endtask

  // Committed entries drain as WB_FULL and then answer no snoop
  task automatic test_drain();
    int id;
    int drained;
    line_data_t data;
    clear_model();
    begin_tx(1, 1'b0);
    data = pattern(line_of(AddrB), 55);
    vb_put(1'b1, AddrB, data);
    commit(1);
    idle(2);
    drained = 0;
    @(negedge clk);
    vb_drain_ready = 1'b1;
    repeat (10) begin
      @(posedge clk);
      if (vb_drain_valid && vb_drain_ready) begin
        drained++;
        if (vb_drain.kind != WB_KIND_FULL || vb_drain.addr != line_of(
                AddrB
            ) || vb_drain.data != data || vb_drain.poison != '0) begin
          $error("drain: wrong line");
          errors++;
        end
      end
    end
    @(negedge clk);
    vb_drain_ready = 1'b0;
    if (drained != 1) begin
      $error("drain: %0d lines drained", drained);
      errors++;
    end
    send_snoop(SNP_INV, AddrB, id);
    wait_answer(id);
    expect_answer("drained", id, SRSP_ACK, '0);
  endtask


  // ===========================================================================
  // Swap-back and drain
  // ===========================================================================

  // One lookup on load port 0, answered one cycle later
  task automatic pipe_lookup(paddr_t addr, output vb_lookup_rsp_t rsp);
    @(negedge clk);
    pipe_lookup_valid    = 1'b1;
    pipe_lookup_req.addr = line_of(addr);
    @(negedge clk);
    pipe_lookup_valid = 1'b0;
    rsp = vb_lookup_rsp[LookupLd0];
  endtask

  task automatic expect_lookup(string name, paddr_t addr, bit hit, thread_t owner, bit committed);
    vb_lookup_rsp_t rsp;
    pipe_lookup(addr, rsp);
    if (rsp.hit != hit || (hit && (rsp.owner != owner || rsp.committed != committed))) begin
      $error("%s: lookup hit %0d owner %0d committed %0d", name, rsp.hit, rsp.owner, rsp.committed);
      errors++;
    end
  endtask

  // A swap-back read on the MSHR port. accepted stays low when no entry holds
  // the line within the wait.
  task automatic mshr_read(paddr_t addr, int wait_cycles, output bit accepted,
                           output line_data_t data);
    int waited;
    accepted = 1'b0;
    data     = '0;
    @(negedge clk);
    mshr_vb_read_valid = 1'b1;
    mshr_vb_read_addr  = line_of(addr);
    waited             = 0;
    while (waited <= wait_cycles) begin
      #1;
      if (vb_read_ready[VbReadMshr]) begin
        accepted = 1'b1;
        break;
      end
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    mshr_vb_read_valid = 1'b0;
    if (!accepted) begin
      return;
    end
    repeat (3) begin
      if (vb_read_rsp_valid[VbReadMshr]) begin
        data = vb_read_rsp[VbReadMshr].data;
        return;
      end
      @(negedge clk);
    end
    $error("swap-back read of %h accepted but never answered", line_of(addr));
    errors++;
  endtask

  // The MSHR took a swap-back of A while A was speculative, then the owner
  // commits and the read is held off by snoop reads. The drain must leave A
  // alone while the MSHR lock names it, and still drain B.
  task automatic test_swap_back_drain();
    bit         accepted;
    line_data_t data;
    line_data_t data_a;
    line_data_t data_b;
    int         drained_a;
    int         drained_b;
    clear_model();
    begin_tx(0, 1'b0);
    data_a = pattern(line_of(AddrA), 41);
    data_b = pattern(line_of(AddrB), 42);
    vb_put(1'b0, AddrA, data_a);
    vb_put(1'b0, AddrB, data_b);
    drained_lines.delete();
    @(negedge clk);
    mshr_lock[2] = '{valid: 1'b1, addr: line_of(AddrA)};
    commit(0);
    @(negedge clk);
    vb_drain_ready = 1'b1;
    idle(12);
    mshr_read(AddrA, 10, accepted, data);
    if (!accepted) begin
      $error("swap-back drain: read of the locked line refused, the drain took it");
      errors++;
    end else if (data != data_a) begin
      $error("swap-back drain: swap-back returned other data");
      errors++;
    end
    @(negedge clk);
    mshr_lock[2] = '0;
    idle(12);
    @(negedge clk);
    vb_drain_ready = 1'b0;
    drained_a = 0;
    drained_b = 0;
    foreach (drained_lines[index]) begin
      if (drained_lines[index] == line_of(AddrA)) drained_a++;
      if (drained_lines[index] == line_of(AddrB)) drained_b++;
    end
    if (drained_a != 0 || drained_b != 1) begin
      $error("swap-back drain: A drained %0d times, B %0d times, expected 0 and 1", drained_a,
             drained_b);
      errors++;
    end
    expect_lookup("swap-back drain A", AddrA, 1'b0, 1'b0, 1'b0);
    expect_lookup("swap-back drain B", AddrB, 1'b0, 1'b0, 1'b0);
  endtask

  // Two entries of different owners read back with the insert port idle and
  // its bus still holding the second line. Each lookup reports its own entry
  // and each read returns its own data.
  task automatic test_vb_readback();
    bit         accepted;
    line_data_t data;
    line_data_t data_a;
    line_data_t data_b;
    clear_model();
    begin_tx(1, 1'b0);
    data_a = pattern(line_of(AddrA), 51);
    data_b = pattern(line_of(AddrB), 52);
    vb_put(1'b1, AddrA, data_a);
    commit(1);
    idle(2);
    begin_tx(0, 1'b0);
    vb_put(1'b0, AddrB, data_b);
    idle(2);
    expect_lookup("readback B", AddrB, 1'b1, 1'b0, 1'b0);
    expect_lookup("readback A", AddrA, 1'b1, 1'b1, 1'b1);
    expect_lookup("readback C", AddrC, 1'b0, 1'b0, 1'b0);
    mshr_read(AddrB, 4, accepted, data);
    if (!accepted || data != data_b) begin
      $error("readback: B accepted %0d with data %s", accepted, data == data_a ? "of A" : "wrong");
      errors++;
    end
    mshr_read(AddrA, 4, accepted, data);
    if (!accepted || data != data_a) begin
      $error("readback: A accepted %0d with data %s", accepted, data == data_b ? "of B" : "wrong");
      errors++;
    end
    expect_lookup("readback B freed", AddrB, 1'b0, 1'b0, 1'b0);
    expect_lookup("readback A freed", AddrA, 1'b0, 1'b0, 1'b0);
    end_tx(0);
  endtask

  // ===========================================================================
  // Committed-entry search
  // ===========================================================================

  // The line is searched on every port in this cycle, and the answer is
  // checked just after the next edge. It gives the committed entries of that
  // cycle and, per owner, the speculative ones.
  task automatic expect_search(string name, paddr_t addr, bit hit,
                               logic [Threads-1:0] speculative = '0);
    vb_search_addr = {SearchPorts{line_of(addr)}};
    @(posedge clk);
    #1;
    for (int unsigned search = 0; search < SearchPorts; search++) begin
      if (vb_search_hit[search] !== hit || vb_search_owner[search] !== speculative) begin
        $error("%s: search %0d of %h hit %0d speculative %b, expected %0d and %b", name, search,
               line_of(addr), vb_search_hit[search], vb_search_owner[search], hit, speculative);
        errors++;
      end
    end
  endtask

  // A speculative entry is answered as its owner's, and one that commits at
  // the edge after the search as committed. While the drain is held the entry
  // keeps hitting, and a search in the cycle of the hand-over still hits. An
  // insert whose owner commits at its edge hits, and a speculative insert is
  // answered as its owner's.
  task automatic test_vb_search();
    bit handed;
    int waited;
    clear_model();
    drained_lines.delete();
    begin_tx(0, 1'b0);
    vb_put(1'b0, AddrA, pattern(line_of(AddrA), 61));
    @(negedge clk);
    expect_search("search speculative", AddrA, 1'b0, 2'b01);
    expect_search("search absent", AddrC, 1'b0);

    commit(0);
    expect_search("search at the commit edge", AddrA, 1'b1);
    repeat (8) begin
      @(negedge clk);
      expect_search("search while the drain is held", AddrA, 1'b1);
    end

    @(negedge clk);
    vb_drain_ready = 1'b1;
    handed = 1'b0;
    waited = 0;
    while (!handed && waited < 20) begin
      handed = vb_drain_valid && vb_drain_ready;
      expect_search("search during the hand-over", AddrA, 1'b1);
      @(negedge clk);
      waited++;
    end
    vb_drain_ready = 1'b0;
    if (!handed || drained_lines.size() != 1) begin
      $error("search: the drain of A did not complete");
      errors++;
    end
    expect_search("search after the hand-over", AddrA, 1'b0);

    // Insert and commit in one cycle
    begin_tx(1, 1'b0);
    @(negedge clk);
    vb_insert_valid  = 1'b1;
    vb_insert.owner  = 1'b1;
    vb_insert.addr   = line_of(AddrB);
    vb_insert.data   = pattern(line_of(AddrB), 62);
    vb_insert.poison = '0;
    commit_q[1]      = 1'b1;
    if (!vb_insert_ready) begin
      $error("search: insert at the commit edge refused");
      errors++;
    end
    expect_search("search of an insert at the commit edge", AddrB, 1'b1);
    @(negedge clk);
    vb_insert_valid = 1'b0;
    expect_search("search after the committed insert", AddrB, 1'b1);

    // Let B leave
    @(negedge clk);
    vb_drain_ready = 1'b1;
    idle(12);
    @(negedge clk);
    vb_drain_ready = 1'b0;
    expect_search("search after the drain of B", AddrB, 1'b0);

    // A speculative insert, then its commit
    begin_tx(1, 1'b0);
    @(negedge clk);
    vb_insert_valid  = 1'b1;
    vb_insert.owner  = 1'b1;
    vb_insert.addr   = line_of(AddrC);
    vb_insert.data   = pattern(line_of(AddrC), 63);
    vb_insert.poison = '0;
    if (!vb_insert_ready) begin
      $error("search: speculative insert refused");
      errors++;
    end
    expect_search("search of a speculative insert", AddrC, 1'b0, 2'b10);
    @(negedge clk);
    vb_insert_valid = 1'b0;
    commit_q[1]     = 1'b1;
    expect_search("search at the commit of C", AddrC, 1'b1);
    @(negedge clk);
    vb_drain_ready = 1'b1;
    idle(12);
    @(negedge clk);
    vb_drain_ready = 1'b0;
    expect_search("search after the drain of C", AddrC, 1'b0);
    vb_search_addr = '0;
  endtask

  // ===========================================================================
  // Throughput
  // ===========================================================================

  // Snoops presented in every cycle that a credit allows
  task automatic send_stream(fab_snp_op_e ops[$], paddr_t addrs[$], ref int ids[$]);
    int sent;
    sent = 0;
    ids.delete();
    @(negedge clk);
    while (sent < addrs.size()) begin
      if (credits > 0) begin
        int id;
        id = next_id;
        next_id = (next_id + 1) % 64;
        answers[id] = '{
            answered: 1'b0,
            op: SRSP_ACK,
            beats: 0,
            data: '0,
            poison: '0,
            accept_cycle: cycle
        };
        credits--;
        snp_valid = 1'b1;
        snp.op    = ops[sent];
        snp.id    = snoop_id_t'(id);
        snp.addr  = line_of(addrs[sent]);
        ids.push_back(id);
        sent++;
      end else begin
        snp_valid = 1'b0;
      end
      @(negedge clk);
    end
    snp_valid = 1'b0;
  endtask

  // SNP_INV to distinct clean lines, no data and no conflict
  task automatic test_throughput(bit report);
    fab_snp_op_e ops   [$];
    paddr_t      addrs [$];
    int          ids   [$];
    int          first;
    int          last;
    clear_model();
    for (int index = 0; index < Lines; index++) begin
      paddr_t addr;
      addr = 44'h0_9000_0000 + paddr_t'(index * LineBytes);
      add_line(index, addr, 1'b1, 1'b0, 1'b1, 2'b00, 2'b00);
      addrs.push_back(addr);
      ops.push_back(SNP_INV);
    end
    send_stream(ops, addrs, ids);
    first = answers[ids[0]].accept_cycle;
    foreach (ids[index]) begin
      wait_answer(ids[index]);
      expect_answer($sformatf("throughput %0d", index), ids[index], SRSP_ACK, '0);
      expect_line($sformatf("throughput %0d", index), index, 1'b0, 1'b0, 1'b0);
    end
    last = cycle;
    expect_aborts("throughput", 0);
    if (report) begin
      $display(
          "tb_snp throughput: %0d SNP_INV to clean lines in %0d cycles, %0.2f cycles per snoop",
          ids.size(), last - first, real'(last - first) / real'(ids.size()));
    end
  endtask

  // Two snoops of one dirty line back to back. The second acts on the line
  // the first one downgraded, so it carries no data.
  task automatic test_same_line();
    paddr_t addrs[$];
    int     ids  [$];
    clear_model();
    add_line(0, AddrB, 1'b1, 1'b1, 1'b1, 2'b00, 2'b00);
    addrs = '{AddrB, AddrB};
    send_stream('{SNP_SHARED, SNP_SHARED}, addrs, ids);
    wait_answer(ids[0]);
    wait_answer(ids[1]);
    expect_answer("same line first", ids[0], SRSP_ACK_DATA, lines[0].data);
    expect_answer("same line second", ids[1], SRSP_ACK, '0);
    expect_line("same line", 0, 1'b1, 1'b0, 1'b0);
  endtask

  // A stream over a few lines in random states, with data, writebacks and
  // repeated lines. The expected answers follow the queue order.
  task automatic test_stream_random(int count);
    localparam int unsigned Pool = 6;
    paddr_t       addrs      [   $];
    int           ids        [   $];
    fab_snp_op_e  ops        [   $];
    fab_srsp_op_e expect_op  [   $];
    line_data_t   expect_data[   $];
    bit           present    [Pool];
    bit           dirty      [Pool];
    bit           touched    [Pool];
    clear_model();
    for (int index = 0; index < Pool; index++) begin
      paddr_t addr;
      addr = 44'h0_A000_0000 + paddr_t'(index * 3 * LineBytes);
      touched[index] = 1'b0;
      present[index] = chance(75);
      dirty[index] = present[index] && chance(50);
      add_line(index, addr, present[index], dirty[index], present[index], 2'b00, 2'b00);
      lines[index].wb_valid      = chance(30);
      lines[index].wb_superseded = lines[index].wb_valid && chance(40);
      lines[index].wb_data       = pattern(line_of(addr), 500 + index);
    end
    for (int step = 0; step < count; step++) begin
      int index;
      fab_snp_op_e op;
      index = $urandom_range(Pool - 1);
      op = fab_snp_op_e'($urandom_range(1));
      addrs.push_back(44'h0_A000_0000 + paddr_t'(index * 3 * LineBytes));
      ops.push_back(op);
      if (present[index] && (dirty[index] || lines[index].wb_valid)) begin
        expect_op.push_back(SRSP_ACK_DATA);
        expect_data.push_back(lines[index].data);
      end else if (lines[index].wb_valid && !lines[index].wb_superseded) begin
        expect_op.push_back(SRSP_ACK_DATA);
        expect_data.push_back(lines[index].wb_data);
      end else begin
        expect_op.push_back(SRSP_ACK);
        expect_data.push_back('0);
      end
      touched[index] = 1'b1;
      dirty[index]   = 1'b0;
      if (op == SNP_INV) present[index] = 1'b0;
    end

    send_stream(ops, addrs, ids);
    foreach (ids[step]) begin
      wait_answer(ids[step]);
      expect_answer($sformatf("stream %0d", step), ids[step], expect_op[step], expect_data[step]);
    end
    expect_aborts("stream", 0);
    for (int index = 0; index < Pool; index++) begin
      if (touched[index]) begin
        expect_line($sformatf("stream line %0d", index), index, present[index], 1'b0, 1'b0);
      end
    end
  endtask

  // ===========================================================================
  // Random decisions
  // ===========================================================================

  // One snoop at a time against random line and thread states. The expected
  // answer follows the conflict table and the newest-copy rule.
  task automatic test_random(int iterations);
    paddr_t addrs[4];
    addrs = '{AddrA, AddrB, AddrC, AddrD};
    for (int iteration = 0; iteration < iterations; iteration++) begin
      int id;
      int index;
      fab_snp_op_e op;
      bit [1:0] active;
      bit [1:0] held;
      bit [1:0] conflict;
      bit present;
      bit keep_valid;
      bit [1:0] rd;
      bit [1:0] wr;
      bit dirty;
      bit excl;
      bit expect_data;
      line_data_t expect_line_data;
      fab_srsp_op_e expect_op;

      clear_model();
      index = $urandom_range(3);
      op = fab_snp_op_e'($urandom_range(1));
      held = '0;
      for (int thread = 0; thread < Threads; thread++) begin
        active[thread] = chance(70);
        // One token, so at most one escalated thread
        held[thread]   = active[thread] && held == '0 && chance(20);
        if (active[thread]) begin
          begin_tx(thread, held[thread]);
          state_q[thread].window_closed = held[thread] ? 1'b0 : chance(50);
        end
      end
      present = chance(80);
      rd = 2'($urandom_range(3)) & active;
      wr = 2'($urandom_range(3)) & active & {chance(30), chance(30)};
      dirty = chance(50) || wr != '0;
      excl = dirty || chance(50);
      if (!present) begin
        rd = '0;
        wr = '0;
        dirty = 1'b0;
      end
      add_line(index, addrs[index], present, dirty, excl, rd, wr);
      lines[index].wb_valid      = chance(25);
      lines[index].wb_superseded = lines[index].wb_valid && chance(40);
      lines[index].wb_data       = pattern(line_of(addrs[index]), 1000 + iteration);

      // Expected outcome
      for (int thread = 0; thread < Threads; thread++) begin
        conflict[thread] = active[thread] &&
            (op == SNP_INV ? (rd[thread] || wr[thread]) : wr[thread]);
      end
      keep_valid = present && (wr & conflict) == '0;
      if ((conflict & held) != '0) begin
        expect_op   = SRSP_RETRY;
        expect_data = 1'b0;
      end else if (keep_valid && (wr & ~conflict) == '0 && (dirty || lines[index].wb_valid)) begin
        expect_op = SRSP_ACK_DATA;
        expect_data = 1'b1;
        expect_line_data = lines[index].data;
      end else if (lines[index].wb_valid && !lines[index].wb_superseded) begin
        expect_op = SRSP_ACK_DATA;
        expect_data = 1'b1;
        expect_line_data = lines[index].wb_data;
      end else begin
        expect_op   = SRSP_ACK;
        expect_data = 1'b0;
      end

      send_snoop(op, addrs[index], id);
      wait_answer(id);
      expect_answer($sformatf("random %0d", iteration), id, expect_op, expect_line_data);
      if (expect_op == SRSP_RETRY) begin
        expect_aborts($sformatf("random %0d retry", iteration), 0);
        expect_line($sformatf("random %0d retry", iteration), index, present, excl, dirty);
      end else begin
        expect_aborts($sformatf("random %0d", iteration), $countones(conflict));
        if (keep_valid) begin
          expect_line($sformatf("random %0d", iteration), index, op == SNP_SHARED, 1'b0, 1'b0);
        end else begin
          expect_line($sformatf("random %0d", iteration), index, 1'b0, 1'b0, 1'b0);
        end
      end
      for (int thread = 0; thread < Threads; thread++) begin
        if (active[thread]) end_tx(thread);
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    credits = 0;
    credit_returns = 0;
    wakes = 0;
    next_id = 0;
    ready_percent = 70;
    snp_valid = 1'b0;
    snp = '0;
    inflight = '0;
    mshr_lock = '0;
    sig_insert_valid = 1'b0;
    sig_insert = '0;
    vb_insert_valid = 1'b0;
    vb_insert = '0;
    vb_drain_ready = 1'b0;
    vb_search_addr = '0;
    pipe_lookup_valid = 1'b0;
    pipe_lookup_req = '0;
    mshr_vb_read_valid = 1'b0;
    mshr_vb_read_addr = '0;
    inject_valid = 1'b0;
    inject = '0;
    clear_model();
    rst_n = 1'b0;
    idle(3);
    @(negedge clk);
    rst_n   = 1'b1;
    credits = Cfg.SnoopQueueDepth;

    for (int pass = 0; pass < 2; pass++) begin
      ready_percent = (pass == 0) ? 100 : 60;
      test_absent();
      test_example();
      test_shared_read_set();
      test_shared_write_set();
      test_dirty(SNP_INV);
      test_dirty(SNP_SHARED);
      test_signature();
      test_signature_held_insert(0);
      test_signature_held_insert(1);
      test_victim_speculative();
      test_victim_committed();
      test_writeback();
      test_superseded_writeback();
      test_escalated(1'b0);
      test_escalated(1'b1);
      test_inflight();
      test_both_threads();
      test_commit_race();
      test_mshr_lock();
      test_mshr_lock_edges();
      test_burst();
      test_signature_parity();
      test_victim_ecc(1'b0);
      test_victim_ecc(1'b1);
      test_capacity();
      test_drain();
      test_swap_back_drain();
      test_vb_readback();
      test_vb_search();
      test_throughput(pass == 0);
      test_same_line();
      repeat (4) test_stream_random(24);
      test_random(300);
    end

    idle(20);
    if (wakes != credit_returns) begin
      $error("%0d store wakes for %0d snoops", wakes, credit_returns);
      errors++;
    end
    if (credits != Cfg.SnoopQueueDepth) begin
      $error("%0d snoop credits held at the end", credits);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_snp (%0d snoop credits returned)", credit_returns);
    end else begin
      $display("FAIL tb_snp: %0d errors", errors);
    end
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on SYNCASYNCNET
// verilator lint_on MULTIDRIVENPROC
// verilator lint_on BLKSEQ
