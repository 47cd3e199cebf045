// =============================================================================
// tb_core.sv : Smoke testbench of the pipes and the data array
// =============================================================================

module tb_core
  import stv_pkg::*;
();

  localparam stv_cfg_t Cfg = StvDefaultCfg;
  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned Sets = Cfg.Sets;
  localparam int unsigned Ways = Cfg.Ways;
  localparam int unsigned TestSets = 32;
  localparam int unsigned TestWays = 4;
  localparam int unsigned TrafficCycles = 20000;
  localparam int unsigned ShareSet = 3;
  localparam int unsigned ShareCycles = 40;
  localparam int unsigned DrainBound = 48;
  localparam int unsigned SdbRefusals = 8;

  // ===========================================================================
  // Clock, reset and plusargs
  // ===========================================================================

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) begin
      $display("FAIL unit-core: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic            [                       1:0]                    ld_req_valid;
  logic            [                       1:0]                    ld_req_ready;
  load_req_t       [                       1:0]                    ld_req;
  logic            [                       1:0]                    ld_rsp_valid;
  load_rsp_t       [                       1:0]                    ld_rsp;
  logic                                                            st_req_valid;
  logic            [                       1:0]                    st_req_ready;
  store_req_t                                                      st_req;
  logic                                                            txop_valid;
  txop_req_t                                                       txop;
  logic                                                            txop_ready;
  logic            [                       1:0]                    txop_done;
  thread_state_t   [                       1:0]                    thread_state;
  logic            [                       1:0]                    thread_end;
  flash_t                                                          flash;
  logic            [                       1:0]                    store_empty;
  logic            [                       2:0]                    lookup_valid;
  lookup_req_t     [                       2:0]                    lookup_req;
  lookup_rsp_t     [                       2:0]                    lookup_rsp;
  vb_lookup_rsp_t  [                       2:0]                    vb_lookup_rsp;
  logic            [                       2:0]                    update_valid;
  line_update_t    [                       2:0]                    update;
  logic            [                       2:0]                    abort_valid;
  abort_req_t      [                       2:0]                    abort_req;
  logic            [                       2:0]                    miss_valid;
  miss_req_t       [                       2:0]                    miss;
  logic            [                       2:0]                    miss_accept;
  logic            [                       1:0]                    wake_valid;
  load_wake_t      [                       1:0]                    wake;
  logic            [                       1:0]                    wake_ready;
  logic                                                            copy_valid;
  copy_req_t                                                       copy;
  logic                                                            copy_done;
  logic                                                            copy_live;
  logic            [               Threads-1:0]                    copy_owner;
  copy_keep_t      [         CopyKeepSlots-1:0]                    copy_keep;
  line_lock_t      [             LockSlots-1:0]                    no_lock;
  inflight_t       [         InflightSlots-1:0]                    inflight;
  sdb_slot_t       [Cfg.StoreBufferEntries-1:0]                    sdb_slot;
  logic            [                       1:0]                    ld_bank_valid;
  logic            [                       1:0]                    ld_bank_drop;
  logic            [                       1:0][     BankBits-1:0] ld_bank;
  logic            [                       1:0][row_bits(Cfg)-1:0] ld_row;
  logic            [                       1:0]                    ld_dirty;
  paddr_t          [                       1:0]                    ld_addr;
  code_t           [                       1:0]                    ld_code;
  logic            [                       1:0]                    ld_syndrome_nz;
  logic            [                       1:0]                    ld_fix_valid;
  word_t           [                       1:0]                    ld_fix_data;
  logic            [                       1:0]                    ld_fix_corrected;
  logic            [                       1:0]                    ld_fix_uncorrectable;
  logic            [                       1:0]                    ld_fix_poison;
  logic            [                       1:0]                    ld_dirty_late;
  logic                                                            sdb_rd_valid;
  logic            [              BankBits-1:0]                    sdb_rd_bank;
  logic            [         row_bits(Cfg)-1:0]                    sdb_rd_row;
  logic                                                            sdb_rd_grant;
  logic                                                            sdb_rd_code_valid;
  code_t                                                           sdb_rd_code;
  logic                                                            sdb_wr_valid;
  logic            [              BankBits-1:0]                    sdb_wr_bank;
  logic            [         row_bits(Cfg)-1:0]                    sdb_wr_row;
  code_t                                                           sdb_wr_code;
  logic                                                            sdb_wr_grant;
  sdb_slot_t                                                       line_drain;
  logic            [                       1:0]                    line_rd_valid;
  line_read_req_t  [                       1:0]                    line_rd;
  logic            [                       1:0]                    line_rd_ready;
  logic            [                       1:0]                    line_rd_rsp_valid;
  line_read_rsp_t  [                       1:0]                    line_rd_rsp;
  logic                                                            line_wr_valid;
  line_write_req_t                                                 line_wr;
  logic                                                            line_wr_ready;
  logic                                                            line_wr_done;
  set_t                                                            scrub_set;
  way_t                                                            scrub_way;
  line_state_t                                                     scrub_state;
  logic                                                            data_update_valid;
  line_update_t                                                    data_update;
  logic                                                            data_abort_valid;
  abort_req_t                                                      data_abort;
  ras_ctrl_t                                                       ras_ctrl;
  logic                                                            inject_valid;
  inject_cmd_t                                                     inject;
  logic                                                            inject_done;
  logic                                                            err_valid;
  err_event_t                                                      err;

  assign no_lock = '0;

  // Scrubber tag reads, its lock and the bank steal
  logic                       scrub_tag_valid;
  logic                       scrub_tag_rsp_valid;
  line_addr_t                 scrub_tag_addr;
  line_lock_t                 scrub_lock;
  logic                       scrub_store_wake;
  line_lock_t [LockSlots-1:0] core_lock;
  logic       [    Banks-1:0] ld_bank_steal;
  line_addr_t                 sdb_rd_line;

  always_comb begin
    core_lock = store_lock;
    core_lock[LockSlotScrub] = scrub_lock;
  end
  assign vb_lookup_rsp = '0;

  stv_req #(
      .Cfg(Cfg)
  ) u_req (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .ld_req_valid_i        (ld_req_valid),
      .ld_req_ready_o        (ld_req_ready),
      .ld_req_i              (ld_req),
      .ld_rsp_valid_o        (ld_rsp_valid),
      .ld_rsp_o              (ld_rsp),
      .st_req_valid_i        (st_req_valid),
      .st_req_ready_o        (st_req_ready),
      .st_req_i              (st_req),
      .txop_valid_o          (txop_valid),
      .txop_o                (txop),
      .txop_ready_i          (txop_ready),
      .txop_done_i           (txop_done),
      .thread_state_i        (thread_state),
      .thread_end_i          (thread_end),
      .flash_i               (flash),
      .store_empty_o         (store_empty),
      .lookup_valid_o        (lookup_valid),
      .lookup_req_o          (lookup_req),
      .lookup_rsp_i          (lookup_rsp),
      .vb_lookup_rsp_i       (vb_lookup_rsp),
      .sig_st_hit_i          (2'b00),
      .update_valid_o        (update_valid),
      .update_o              (update),
      .abort_valid_o         (abort_valid),
      .abort_o               (abort_req),
      .miss_valid_o          (miss_valid),
      .miss_o                (miss),
      .miss_accept_i         (miss_accept),
      .wake_valid_i          (wake_valid),
      .wake_i                (wake),
      .wake_ready_o          (wake_ready),
      .mshr_store_wake_i     (mshr_store_wake || share_wake || scrub_store_wake),
      .snp_store_wake_i      (snoop_wake),
      .abt_store_wake_i      (1'b0),
      .mshr_line_wake_valid_i(mshr_line_wake),
      .mshr_line_wake_addr_i (mshr_line_wake_addr),
      .line_wake_valid_i     (line_wake_valid),
      .line_wake_addr_i      (line_wake_addr),
      .copy_valid_o          (copy_valid),
      .copy_o                (copy),
      .copy_ready_i          (copy_ready),
      .copy_done_i           (copy_done),
      .copy_live_o           (copy_live),
      .copy_owner_o          (copy_owner),
      .copy_keep_o           (copy_keep),
      .mshr_lock_i           (core_lock),
      .snp_lock_i            (no_lock),
      .inflight_o            (inflight),
      .sdb_slot_o            (sdb_slot),
      .ld_bank_valid_o       (ld_bank_valid),
      .ld_bank_drop_o        (ld_bank_drop),
      .ld_bank_steal_i       (ld_bank_steal),
      .ld_bank_o             (ld_bank),
      .ld_row_o              (ld_row),
      .ld_dirty_o            (ld_dirty),
      .ld_addr_o             (ld_addr),
      .ld_code_i             (ld_code),
      .ld_syndrome_nz_i      (ld_syndrome_nz),
      .ld_fix_valid_i        (ld_fix_valid),
      .ld_fix_data_i         (ld_fix_data),
      .ld_fix_corrected_i    (ld_fix_corrected),
      .ld_fix_uncorrectable_i(ld_fix_uncorrectable),
      .ld_fix_poison_i       (ld_fix_poison),
      .ld_dirty_late_o       (ld_dirty_late),
      .sdb_rd_valid_o        (sdb_rd_valid),
      .sdb_rd_line_o         (sdb_rd_line),
      .sdb_rd_bank_o         (sdb_rd_bank),
      .sdb_rd_row_o          (sdb_rd_row),
      .sdb_rd_grant_i        (sdb_rd_grant),
      .sdb_rd_code_valid_i   (sdb_rd_code_valid),
      .sdb_rd_code_i         (sdb_rd_code),
      .sdb_wr_valid_o        (sdb_wr_valid),
      .sdb_wr_bank_o         (sdb_wr_bank),
      .sdb_wr_row_o          (sdb_wr_row),
      .sdb_wr_code_o         (sdb_wr_code),
      .sdb_wr_grant_i        (sdb_wr_grant),
      .line_drain_i          (line_drain)
  );

  stv_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .ld_bank_valid_i       (ld_bank_valid),
      .ld_bank_drop_i        (ld_bank_drop),
      .ld_bank_i             (ld_bank),
      .ld_row_i              (ld_row),
      .ld_dirty_i            (ld_dirty),
      .ld_addr_i             (ld_addr),
      .ld_code_o             (ld_code),
      .ld_syndrome_nz_o      (ld_syndrome_nz),
      .ld_fix_valid_o        (ld_fix_valid),
      .ld_fix_data_o         (ld_fix_data),
      .ld_fix_corrected_o    (ld_fix_corrected),
      .ld_fix_uncorrectable_o(ld_fix_uncorrectable),
      .ld_fix_poison_o       (ld_fix_poison),
      .ld_dirty_late_i       (ld_dirty_late),
      .ld_bank_steal_o       (ld_bank_steal),
      .sdb_rd_valid_i        (sdb_rd_valid),
      .sdb_rd_line_i         (sdb_rd_line),
      .sdb_rd_bank_i         (sdb_rd_bank),
      .sdb_rd_row_i          (sdb_rd_row),
      .sdb_rd_grant_o        (sdb_rd_grant),
      .sdb_rd_code_valid_o   (sdb_rd_code_valid),
      .sdb_rd_code_o         (sdb_rd_code),
      .sdb_wr_valid_i        (sdb_wr_valid),
      .sdb_wr_bank_i         (sdb_wr_bank),
      .sdb_wr_row_i          (sdb_wr_row),
      .sdb_wr_code_i         (sdb_wr_code),
      .sdb_wr_grant_o        (sdb_wr_grant),
      .sdb_slot_i            (sdb_slot),
      .line_drain_o          (line_drain),
      .line_rd_valid_i       (line_rd_valid),
      .line_rd_i             (line_rd),
      .line_rd_ready_o       (line_rd_ready),
      .line_rd_rsp_valid_o   (line_rd_rsp_valid),
      .line_rd_rsp_o         (line_rd_rsp),
      .line_wr_valid_i       (line_wr_valid),
      .line_wr_i             (line_wr),
      .line_wr_ready_o       (line_wr_ready),
      .line_wr_done_o        (line_wr_done),
      .scrub_set_o           (scrub_set),
      .scrub_way_o           (scrub_way),
      .scrub_state_i         (scrub_state),
      .scrub_tag_valid_o     (scrub_tag_valid),
      .scrub_tag_ready_i     (1'b1),
      .scrub_tag_rsp_valid_i (scrub_tag_rsp_valid),
      .scrub_tag_addr_i      (scrub_tag_addr),
      .scrub_tag_error_i     (1'b0),
      .scrub_lock_o          (scrub_lock),
      .scrub_store_wake_o    (scrub_store_wake),
      .mshr_lock_i           (copy_lock),
      .snp_lock_i            (no_lock),
      .update_valid_o        (data_update_valid),
      .update_o              (data_update),
      .abort_valid_o         (data_abort_valid),
      .abort_o               (data_abort),
      .thread_state_i        (thread_state),
      .flash_i               (flash),
      .ras_ctrl_i            (ras_ctrl),
      .inject_valid_i        (inject_valid),
      .inject_i              (inject),
      .inject_done_o         (inject_done),
      .err_valid_o           (err_valid),
      .err_o                 (err)
  );


  // ===========================================================================
  // Line state model
  // ===========================================================================

  line_addr_t tags[Sets][Ways];
  line_state_t states[Sets][Ways];
  int unsigned errors;
  int unsigned aborts;

  function automatic set_t set_of(line_addr_t line);
    return set_t'(line[SetBits-1:0]);
  endfunction

  // Test lines keep a fixed way: tag 0x40 + way
  function automatic int unsigned way_of(line_addr_t line);
    return int'(line[SetBits+:8]) - 'h40;
  endfunction

  function automatic lookup_rsp_t look(line_addr_t line);
    lookup_rsp_t rsp;
    rsp = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (states[set_of(line)][w].valid && tags[set_of(line)][w] == line) begin
        rsp.hit   = 1'b1;
        rsp.way   = way_t'(w);
        rsp.state = states[set_of(line)][w];
      end
    end
    return rsp;
  endfunction

  // Updates of a cycle are seen by the lookups of the same cycle
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned p = 0; p < 3; p++) begin
        if (update_valid[p]) begin
          unique case (update[p].kind)
            UPD_SET_READ:   states[update[p].set][update[p].way].rd |= update[p].rd;
            UPD_SET_WRITE: begin
              if (!states[update[p].set][update[p].way].valid
                  || !states[update[p].set][update[p].way].excl) begin
                $display("FAIL unit-core: store performed on a line not valid and exclusive");
                errors++;
              end
              if (update[p].wr != '0 && states[update[p].set][update[p].way].dirty
                  && (states[update[p].set][update[p].way].wr & update[p].wr) == '0
                  && !u_req.u_store.sdb_push_o.waiting) begin
                $display("FAIL unit-core: tracked store performed on dirty line %h without a copy",
                         update[p].addr);
                errors++;
              end
              states[update[p].set][update[p].way].dirty = 1'b1;
              states[update[p].set][update[p].way].wr |= update[p].wr;
            end
            UPD_INVALIDATE: states[update[p].set][update[p].way] = '0;
            default: begin
              $display("FAIL unit-core: unexpected update kind %0d", update[p].kind);
              errors++;
            end
          endcase
        end
      end
      if (data_update_valid) begin
        states[data_update.set][data_update.way] = '0;
      end
      for (int unsigned t = 0; t < 2; t++) begin
        if (flash.rollback[t]) begin
          for (int unsigned s = 0; s < Sets; s++) begin
            for (int unsigned w = 0; w < Ways; w++) begin
              logic keep;
              keep = 1'b0;
              for (int unsigned k = 0; k < CopyKeepSlots; k++) begin
                keep |= copy_keep[k].valid && copy_keep[k].set == set_t'(s)
                        && copy_keep[k].way == way_t'(w);
              end
              if (states[s][w].wr[t] && keep) begin
                states[s][w].wr[t] = 1'b0;
                states[s][w].rd[t] = 1'b0;
              end else if (states[s][w].wr[t]) begin
                states[s][w] = '0;
              end else begin
                states[s][w].rd[t] = 1'b0;
              end
            end
          end
        end
      end
      for (int unsigned p = 0; p < 3; p++) begin
        lookup_rsp[p] <= lookup_valid[p] ? look(lookup_req[p].addr) : '0;
        if (abort_valid[p]) begin
          aborts++;
        end
      end
    end
  end

  assign scrub_state = states[scrub_set][scrub_way];

  always_ff @(posedge clk) begin
    scrub_tag_rsp_valid <= scrub_tag_valid;
    scrub_tag_addr      <= tags[scrub_set][scrub_way];
  end

  // ===========================================================================
  // Reference memory
  // ===========================================================================

  // Thread t stores to way t of the test sets; ways 2 and 3 are read only.
  // ref_mem is the committed image and spec_mem the view of thread 0, which
  // alone runs transactions. In the conflict phase thread 1 also loads words
  // 0 to 6 of way 0 and stores to word 7 of it, which thread 0 leaves alone.
  word_t ref_mem [TestSets][TestWays][LineWords];
  word_t spec_mem[TestSets][TestWays][LineWords];
  logic  poisoned[TestSets][TestWays][LineWords];

  function automatic line_addr_t line_addr(int unsigned set, int unsigned way);
    return line_addr_t'((64'h40 + 64'(way)) << SetBits) | line_addr_t'(set);
  endfunction

  function automatic word_t initial_word(int unsigned set, int unsigned way, int unsigned word);
    return {16'hA5A5, 8'(set), 8'(way), 8'(word), 24'h5A5A5A};
  endfunction

  function automatic word_t expect_of(word_t data, paddr_t addr, access_size_e size);
    word_t shifted;
    shifted = data >> (8 * addr[2:0]);
    unique case (size)
      SIZE_1:  return {56'b0, shifted[7:0]};
      SIZE_2:  return {48'b0, shifted[15:0]};
      SIZE_4:  return {32'b0, shifted[31:0]};
      default: return shifted;
    endcase
  endfunction

  // ===========================================================================
  // Miss, copy and install model
  // ===========================================================================

  miss_req_t   miss_queue      [$];
  logic        mshr_store_wake;
  logic        mshr_line_wake;
  line_addr_t  mshr_line_wake_addr;
  logic        line_wake_valid;
  line_addr_t  line_wake_addr;
  int unsigned line_wake_count;
  logic        copy_ready;
  logic        install_busy;
  int unsigned miss_count;
  int unsigned copy_count;
  int unsigned wake_count;

  // One miss in ten is refused, as a full MSHR file would
  logic        miss_refuse_q;
  logic        model_on;
  logic        refuse_all;
  logic        accept_all;

  // The model holds at most 12 misses, as the MSHR file bounds the lines
  always @(posedge clk) begin
    miss_refuse_q <= refuse_all ||
        (!accept_all && ($urandom_range(9) == 0 || miss_queue.size() >= 10));
  end
  assign miss_accept = {3{!miss_refuse_q}};

  // The accept answers the miss of the cycle before
  logic      [2:0] miss_valid_q;
  miss_req_t [2:0] miss_q;

  always @(posedge clk) begin
    miss_valid_q <= rst_n ? miss_valid : '0;
    miss_q       <= miss;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned p = 0; p < 3; p++) begin
        if (miss_valid_q[p] && miss_accept[p]) begin
          miss_queue.push_back(miss_q[p]);
          miss_count++;
        end
      end
    end
  end

  // The tag write of an install or upgrade is seen by the store queues for
  // one cycle
  task automatic line_wake(line_addr_t line);
    int unsigned count;
    line_wake_count++;
    count = line_wake_count;
    line_wake_valid <= 1'b1;
    line_wake_addr  <= line;
    fork
      begin
        @(posedge clk);
        if (line_wake_count == count) line_wake_valid <= 1'b0;
      end
    join_none
  endtask

  task automatic install(int unsigned set, int unsigned way);
    while (install_busy) @(posedge clk);
    install_busy = 1'b1;
    line_wr_valid <= 1'b1;
    line_wr.set <= set_t'(set);
    line_wr.way <= way_t'(way);
    line_wr.poison <= '0;
    for (int unsigned w = 0; w < LineWords; w++) begin
      line_wr.data[64*w+:64] <= ref_mem[set][way][w];
    end
    @(posedge clk);
    while (!line_wr_ready) @(posedge clk);
    line_wr_valid <= 1'b0;
    @(posedge clk);
    while (!line_wr_done) @(posedge clk);
    tags[set][way] = line_addr(set, way);
    states[set][way] = '0;
    states[set][way].valid = 1'b1;
    states[set][way].excl = 1'b1;
    line_wake(line_addr(set, way));
    install_busy = 1'b0;
  endtask

  initial begin
    mshr_store_wake = 1'b0;
    mshr_line_wake = 1'b0;
    mshr_line_wake_addr = '0;
    line_wake_valid = 1'b0;
    line_wake_addr = '0;
    line_wake_count = 0;
    wake_valid = '0;
    wake = '0;
    install_busy = 1'b0;
    forever begin
      @(posedge clk);
      mshr_store_wake <= 1'b0;
      mshr_line_wake <= 1'b0;
      if (miss_queue.size() != 0 && model_on) begin
        miss_req_t  head;
        line_addr_t line;
        head = miss_queue.pop_front();
        line = head.addr[PaddrBits-1:OffsetBits];
        repeat ($urandom_range(12, 4)) @(posedge clk);
        if (!states[set_of(line)][way_of(line)].valid) begin
          install(32'(set_of(line)), way_of(line));
        end else if (head.upgrade) begin
          states[set_of(line)][way_of(line)].excl = 1'b1;
          line_wake(line);
        end else if (head.port == PORT_ST) begin
          // A second miss of the line joined the first one's install
          line_wake(line);
        end
        @(posedge clk);
        if (head.port == PORT_ST) begin
          mshr_line_wake <= 1'b1;
          mshr_line_wake_addr <= line;
        end else begin
          int unsigned p;
          p = head.port == PORT_LD0 ? 0 : 1;
          wake_valid[p] <= 1'b1;
          wake[p].thread <= head.thread;
          wake[p].id <= head.id;
          wake[p].addr <= head.addr;
          wake[p].size <= head.size;
          wake[p].tracked <= head.tracked;
          wake[p].seq <= head.seq;
          wake[p].error <= 1'b0;
          @(posedge clk);
          while (!wake_ready[p]) @(posedge clk);
          wake_valid[p] <= 1'b0;
          wake_count++;
        end
      end
    end
  end

  // A clean copy locks its line and reads it, which releases the stores that
  // wait for it. It leaves the line clean only when no store waits.
  line_lock_t [LockSlots-1:0] copy_lock;
  line_lock_t [LockSlots-1:0] hold_lock;
  line_lock_t [LockSlots-1:0] store_lock;

  // The sharing phase holds its locks in slots that the copy model leaves free
  assign store_lock = copy_lock | hold_lock;

  line_addr_t                 copy_line;
  logic                       copy_kept;

  initial begin
    copy_ready = 1'b1;
    copy_done  = 1'b0;
    copy_lock  = '0;
    forever begin
      @(posedge clk);
      copy_done <= 1'b0;
      if (copy_valid && copy_ready) begin
        copy_line = copy.addr;
        copy_ready <= 1'b0;
        copy_lock[LockSlotCopy].valid <= 1'b1;
        copy_lock[LockSlotCopy].addr <= copy.addr;
        copy_count++;
        repeat ($urandom_range(8, 3)) @(posedge clk);
        copy_kept = copy_live;
        copy_done <= 1'b1;
        @(posedge clk);
        copy_done <= 1'b0;
        repeat (2) @(posedge clk);
        if (!copy_kept) begin
          if (states[copy_line[SetBits-1:0]][way_of(copy_line)].wr != '0) begin
            $display("FAIL unit-core: clean copy of a write-set line");
            errors++;
          end
          states[copy_line[SetBits-1:0]][way_of(copy_line)].dirty = 1'b0;
        end
        copy_lock[LockSlotCopy].valid <= 1'b0;
        mshr_store_wake <= 1'b1;
        copy_ready <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // TX operation model
  // ===========================================================================

  logic [1:0] txop_pending;
  txop_req_t txop_held[2];
  int unsigned commits;
  int unsigned rollbacks;
  flash_t flash_q;

  assign txop_ready = 1'b1;
  assign flash = flash_q;

  function automatic logic abort_applies(abort_req_t request);
    return thread_state[request.thread].active && !thread_state[request.thread].doomed
           && request.seq == thread_state[request.thread].seq;
  endfunction

  // End flag of each thread, high in the cycle before an abort or an
  // outermost TXEND shows in the thread state
  always_comb begin
    for (int unsigned t = 0; t < 2; t++) begin
      thread_end[t] = 1'b0;
      for (int unsigned p = 0; p < 3; p++) begin
        if (abort_valid[p] && abort_applies(abort_req[p]) && int'(abort_req[p].thread) == t) begin
          thread_end[t] = 1'b1;
        end
      end
      if (data_abort_valid && abort_applies(data_abort) && int'(data_abort.thread) == t) begin
        thread_end[t] = 1'b1;
      end
      if (txop_pending[t] && txop_held[t].op == OP_TXEND && thread_state[t].depth == 4'd1
          && (store_empty[t] || thread_state[t].doomed)) begin
        thread_end[t] = 1'b1;
      end
    end
  end

  // Aborts are decided in their cycle and flash in the next one
  always @(posedge clk) begin
    txop_done <= '0;
    flash_q   <= '0;
    if (rst_n) begin
      logic [1:0] doom;
      doom = '0;
      for (int unsigned p = 0; p < 3; p++) begin
        if (abort_valid[p] && abort_applies(abort_req[p])) doom[abort_req[p].thread] = 1'b1;
      end
      if (data_abort_valid && abort_applies(data_abort)) doom[data_abort.thread] = 1'b1;
      for (int unsigned t = 0; t < 2; t++) begin
        if (doom[t]) begin
          thread_state[t].doomed <= 1'b1;
          flash_q.rollback[t] <= 1'b1;
          rollbacks++;
        end
      end
      for (int unsigned t = 0; t < 2; t++) begin
        if (txop_pending[t] && (txop_held[t].op != OP_TXEND || store_empty[t]
                                || thread_state[t].doomed) && !doom[t]) begin
          txop_pending[t] <= 1'b0;
          txop_done[t] <= 1'b1;
          unique case (txop_held[t].op)
            OP_TXBEGIN: begin
              thread_state[t].active <= 1'b1;
              thread_state[t].depth  <= thread_state[t].depth + 1'b1;
              if (thread_state[t].depth == '0) begin
                thread_state[t].seq <= thread_state[t].seq + 1'b1;
              end
            end
            OP_TXEND: begin
              thread_state[t].depth <= thread_state[t].depth - 1'b1;
              if (thread_state[t].depth == 4'd1) begin
                thread_state[t].active <= 1'b0;
                thread_state[t].doomed <= 1'b0;
                if (thread_state[t].doomed) begin
                  spec_mem = ref_mem;
                end else begin
                  commits++;
                  ref_mem = spec_mem;
                  for (int unsigned s = 0; s < Sets; s++) begin
                    for (int unsigned w = 0; w < Ways; w++) begin
                      states[s][w].rd[t] = 1'b0;
                      states[s][w].wr[t] = 1'b0;
                    end
                  end
                end
              end
            end
            default: ;
          endcase
        end
      end
      if (txop_valid) begin
        if (txop_pending[txop.thread]) begin
          $display("FAIL unit-core: second TX operation of thread %0d", txop.thread);
          errors++;
        end
        txop_pending[txop.thread] <= 1'b1;
        txop_held[txop.thread] <= txop;
      end
    end
  end

  // ===========================================================================
  // Load and store drivers
  // ===========================================================================

  typedef struct {
    logic         valid;
    logic         check;
    logic         tracked;
    word_t        expected;
    logic         poison;
    int unsigned  accepted;
    paddr_t       addr;
    access_size_e size;
    int unsigned  set;
    int unsigned  way;
    int unsigned  word;
  } outstanding_t;

  outstanding_t       outstanding          [2] [2][64];
  int unsigned        ld_count             [2];
  int unsigned        next_id              [2];
  int unsigned        thread_loads         [2];
  int unsigned        ok_count;
  int unsigned        replay_count;
  int unsigned        poison_count;
  int unsigned        aborted_count;
  int unsigned        st_count;
  int unsigned        late_count;
  int unsigned        event_count;
  int unsigned        ue_count;

  // Traffic controls
  logic               traffic;
  logic               direct_ports;
  logic               stores_on;
  logic               conflict_mode;
  int unsigned        load_percent;
  int unsigned        store_percent;
  int unsigned        read_only_way;
  logic         [1:0] loads_on;
  logic               bank_mode;
  int unsigned        bank_word            [2];
  logic               op_pending;
  store_req_t         op_req;
  store_req_t         script               [$];

  // Store slot sharing
  logic               share_on;
  logic               share_wake;
  logic               share_check;
  thread_t            share_thread;
  thread_t            share_last;
  int unsigned        share_lookups;
  int unsigned        share_repeats;

  // Copy parking
  logic               copy_valid_q;
  int unsigned        copy_checks;
  logic               snoop_wakes_on;
  logic               snoop_wake;
  logic         [1:0] copy_waiting;
  int unsigned        copy_wait_checks;

  // An id is busy while its load waits, including the one accepted at this
  // edge, which the scoreboard may not have seen yet
  function automatic logic id_busy(int unsigned p, thread_t thread, int unsigned id);
    return outstanding[p][thread][id%64].valid
           || (ld_req_valid[p] && ld_req_ready[p] && ld_req[p].thread == thread
               && ld_req[p].id == load_id_t'(id));
  endfunction

  function automatic paddr_t random_addr(int unsigned set, int unsigned way, int unsigned word,
                                         access_size_e size);
    paddr_t addr;
    addr = {line_addr(set, way), 6'b0};
    addr[5:3] = 3'(word);
    unique case (size)
      SIZE_1:  addr[2:0] = 3'($urandom);
      SIZE_2:  addr[2:0] = {2'($urandom), 1'b0};
      SIZE_4:  addr[2:0] = {1'($urandom), 2'b0};
      default: addr[2:0] = 3'b0;
    endcase
    return addr;
  endfunction

  always @(posedge clk) begin
    if (!traffic) begin
      if (!direct_ports) ld_req_valid <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (!ld_req_valid[p] || ld_req_ready[p]) begin
          access_size_e size;
          thread_t thread;
          int unsigned way;
          int unsigned word;
          size   = access_size_e'($urandom_range(3));
          thread = thread_t'($urandom_range(1));
          if (conflict_mode) begin
            way = thread ? $urandom_range(3) : ($urandom_range(2) == 0 ? 0 : 2 + $urandom_range(1));
          end else begin
            way = $urandom_range(2) == 0 ? int'(thread) : 2 + $urandom_range(1);
          end
          if (read_only_way != 0) way = read_only_way;
          word = conflict_mode && way == 0 ? $urandom_range(6) : $urandom_range(7);
          if (bank_mode) begin
            way  = 2 + $urandom_range(1);
            word = bank_word[p];
            size = SIZE_8;
          end
          // Skip ids still waiting on a miss
          for (int unsigned i = 0; i < 64 && id_busy(p, thread, next_id[p]); i++) begin
            next_id[p]++;
          end
          ld_req_valid[p] <= $urandom_range(
              99
          ) < load_percent && loads_on[thread] && !id_busy(
              p, thread, next_id[p]
          );
          ld_req[p].thread <= thread;
          ld_req[p].id <= load_id_t'(next_id[p]);
          next_id[p]++;
          ld_req[p].size <= size;
          ld_req[p].addr <= random_addr(
              bank_mode ? 2 * $urandom_range(
                  TestSets / 2 - 1
              ) : $urandom_range(
                  TestSets - 1
              ),
              way,
              word,
              size
          );
        end
      end
    end
  end

  // TX operations take the store port ahead of stores
  always @(posedge clk) begin
    if (op_pending && st_req_valid && st_req_ready[st_req.thread] && st_req.op != OP_ST) begin
      op_pending <= 1'b0;
    end
    if (op_pending) begin
      st_req_valid <= 1'b1;
      st_req <= op_req;
    end else if (share_on) begin
      // Both threads store every cycle and take the port in turn. A store
      // that finds its queue full is withdrawn.
      st_req_valid <= 1'b1;
      st_req.thread <= share_thread;
      st_req.op <= OP_ST;
      st_req.addr <= random_addr(
          $urandom_range(TestSets - 1), 32'(share_thread), $urandom_range(7), SIZE_8
      );
      st_req.data <= {$urandom, $urandom};
      st_req.mask <= 8'hFF;
      st_req.constrained <= 1'b0;
      st_req.code <= '0;
      share_thread <= !share_thread;
    end else if (script.size() != 0) begin
      // Scripted stores go back to back, each as soon as the one before is taken
      if (st_req_valid && st_req == script[0] && st_req_ready[st_req.thread]) begin
        void'(script.pop_front());
      end
      st_req_valid <= script.size() != 0;
      if (script.size() != 0) st_req <= script[0];
    end else if (!traffic || !stores_on) begin
      if (!direct_ports) st_req_valid <= 1'b0;
    end else begin
      thread_t thread;
      logic [7:0] mask;
      int unsigned way;
      int unsigned word;
      thread = thread_t'($urandom_range(1));
      mask = $urandom_range(1) != 0 ? 8'hFF :
          8'(1 << $urandom_range(7)) | 8'(1 << $urandom_range(7));
      way = 32'(thread);
      word = $urandom_range(7);
      if (conflict_mode && thread == 0) begin
        word = $urandom_range(6);
      end else if (conflict_mode && $urandom_range(3) == 0) begin
        way  = 0;
        word = 7;
      end
      st_req_valid <= $urandom_range(
          99
      ) < store_percent && !(conflict_mode && thread == 0 && !thread_state[0].active);
      st_req.thread <= thread;
      st_req.op <= OP_ST;
      st_req.addr <= random_addr($urandom_range(TestSets - 1), way, word, SIZE_8);
      st_req.data <= {$urandom, $urandom};
      st_req.mask <= mask;
      st_req.constrained <= 1'b0;
      st_req.code <= '0;
    end
  end

  // Accepted loads take their expected value before the stores of the same
  // cycle, which are ordered after them.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (ld_req_valid[p] && ld_req_ready[p]) begin
          outstanding_t entry;
          line_addr_t   line;
          int unsigned  set;
          int unsigned  way;
          int unsigned  word;
          line = ld_req[p].addr[PaddrBits-1:OffsetBits];
          set  = int'(line[SetBits-1:0]);
          way  = way_of(line);
          word = int'(ld_req[p].addr[5:3]);
          if (outstanding[p][ld_req[p].thread][ld_req[p].id].valid) begin
            $display("FAIL unit-core: load id %0d reused on port %0d", ld_req[p].id, p);
            errors++;
          end
          entry.valid = 1'b1;
          entry.check = 1'b1;
          entry.tracked = thread_state[ld_req[p].thread].active
                          && !thread_state[ld_req[p].thread].suspended;
          entry.expected = expect_of(
            ld_req[p].thread == 0 ? spec_mem[set][way][word] : ref_mem[set][way][word],
            ld_req[p].addr,
            ld_req[p].size
          );
          entry.poison = poisoned[set][way][word];
          entry.accepted = cycle;
          entry.addr = ld_req[p].addr;
          entry.size = ld_req[p].size;
          entry.set = set;
          entry.way = way;
          entry.word = word;
          outstanding[p][ld_req[p].thread][ld_req[p].id] = entry;
          ld_count[p]++;
          thread_loads[ld_req[p].thread]++;
        end
      end
      if (st_req_valid && st_req_ready[st_req.thread] && st_req.op == OP_ST) begin
        line_addr_t line;
        int unsigned set;
        int unsigned way;
        int unsigned word;
        logic tracked;
        line = st_req.addr[PaddrBits-1:OffsetBits];
        set = int'(line[SetBits-1:0]);
        way = way_of(line);
        word = int'(st_req.addr[5:3]);
        tracked = thread_state[st_req.thread].active && !thread_state[st_req.thread].suspended;
        for (int unsigned b = 0; b < 8; b++) begin
          if (st_req.mask[b]) begin
            spec_mem[set][way][word][8*b+:8] = st_req.data[8*b+:8];
            if (!tracked) ref_mem[set][way][word][8*b+:8] = st_req.data[8*b+:8];
          end
        end
        if (st_req.mask == 8'hFF) begin
          poisoned[set][way][word] = 1'b0;
        end
        st_count++;
      end
    end
  end

  // Responses. A load of thread 1 may also see a commit that came after it
  // was accepted.
  always @(posedge clk) begin
    if (rst_n) begin
      if (err_valid) begin
        event_count++;
        if (err.cls == ERR_DATA_UE) ue_count++;
      end
      for (int unsigned p = 0; p < 2; p++) begin
        if (ld_rsp_valid[p]) begin
          outstanding_t entry;
          word_t now;
          entry = outstanding[p][ld_rsp[p].thread][ld_rsp[p].id];
          if (!entry.valid) begin
            $display(
                "FAIL unit-core: response without a load, port %0d id %0d status %0d cycle %0d", p,
                ld_rsp[p].id, ld_rsp[p].status, cycle);
            errors++;
          end else if (ld_rsp[p].status == LD_OK) begin
            ok_count++;
            now = expect_of(ref_mem[entry.set][entry.way][entry.word], entry.addr, entry.size);
            if (cycle - entry.accepted != 3) begin
              late_count++;
            end
            if (entry.check && (entry.poison || (ld_rsp[p].data != entry.expected
                                                 && !(ld_rsp[p].thread == 1 && ld_rsp[p].data == now)))) begin
              $display(
                  "FAIL unit-core: port %0d thread %0d addr %h size %0d data %h expected %h%s cycle %0d",
                  p, ld_rsp[p].thread, entry.addr, entry.size, ld_rsp[p].data, entry.expected,
                  entry.poison ? " (poisoned)" : "", cycle);
              errors++;
            end
          end else if (ld_rsp[p].status == LD_REPLAY) begin
            replay_count++;
          end else if (ld_rsp[p].status == LD_POISON && entry.poison) begin
            poison_count++;
          end else if (ld_rsp[p].status == LD_ABORTED && entry.tracked) begin
            aborted_count++;
          end else begin
            $display("FAIL unit-core: port %0d addr %h status %0d", p, entry.addr,
                     ld_rsp[p].status);
            errors++;
          end
          outstanding[p][ld_rsp[p].thread][ld_rsp[p].id].valid = 1'b0;
          thread_loads[ld_rsp[p].thread]--;
        end
      end
    end
  end

  // ===========================================================================
  // Store slot sharing monitor
  // ===========================================================================

  // Thread t stores to way t, so the way names the thread of a store lookup
  always @(posedge clk) begin
    if (rst_n && share_check && lookup_valid[LookupSt]) begin
      thread_t thread;
      thread = thread_t'(way_of(lookup_req[LookupSt].addr));
      if (share_lookups != 0 && thread == share_last) begin
        share_repeats++;
      end
      share_last = thread;
      share_lookups++;
    end
  end

  // ===========================================================================
  // Copy parking monitor
  // ===========================================================================

  // A copy request rises the cycle after its store entered the store data
  // buffer as a waiting entry, so the thread's next store is looked up at
  // once. The conflict phase is left out, where thread 1 also stores to way 0.
  logic copy_push_waiting_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_valid_q <= 1'b0;
      copy_push_waiting_q <= 1'b0;
    end else begin
      copy_valid_q <= copy_valid;
      copy_push_waiting_q <= u_req.sdb_push_valid && u_req.sdb_push.waiting;
      if (copy_valid && !copy_valid_q && !conflict_mode) begin
        copy_checks++;
        if (!copy_push_waiting_q) begin
          $display("FAIL unit-core: the store of the copy request of line %h did not enter waiting",
                   copy.addr);
          errors++;
        end
      end
    end
  end

  // Snoop wakes arrive at random while a copy is requested or under way. No
  // bank write may reach the copied line before the copy has read it.
  always @(posedge clk) begin
    snoop_wake <= rst_n && snoop_wakes_on && $urandom_range(3) == 0;
  end

  function automatic logic row_of_line(line_addr_t line, logic [BankBits-1:0] bank,
                                       logic [row_bits(Cfg)-1:0] row);
    set_t set;
    set = set_of(line);
    return bank[BankBits-1] == set[0]
        && row == (row_bits(Cfg))'(((32'(set) >> 1) << way_bits(Cfg)) | 32'(way_of(line)));
  endfunction

  line_addr_t monitor_line;
  logic    write_tracked;
  thread_t write_thread;

  assign write_tracked = u_req.u_sdb.entries_q[u_req.u_sdb.write_index].tracked;
  assign write_thread  = u_req.u_sdb.entries_q[u_req.u_sdb.write_index].thread;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_waiting <= '0;
    end else begin
      logic [1:0] waiting;
      waiting = copy_waiting;
      if (copy_valid && !copy_valid_q) begin
        waiting[0] = 1'b1;
      end
      if (copy_valid && copy_ready) begin
        waiting[1] = 1'b1;
        monitor_line = copy.addr;
      end
      // Older entries of the line drain ahead of the copy, so only a tracked
      // entry of the copy's owner, which needed the copy, is out of place
      if (sdb_wr_valid && sdb_wr_grant && write_tracked
          && ((copy_valid && row_of_line(copy.addr, sdb_wr_bank, sdb_wr_row)
               && write_thread == u_req.u_store.copy_thread_q[0])
              || (waiting[1]
                  && row_of_line(monitor_line, sdb_wr_bank, sdb_wr_row)
                  && write_thread == u_req.u_store.engine_thread_q))) begin
        $display("FAIL unit-core: a store buffer write reached a line before its copy read it");
        errors++;
      end
      if (waiting != '0 && snoop_wake) begin
        copy_wait_checks++;
      end
      if (!copy_valid) begin
        waiting[0] = 1'b0;
      end
      if (copy_done) begin
        waiting[1] = 1'b0;
      end
      copy_waiting <= waiting;
    end
  end

  // ===========================================================================
  // Store wake monitor
  // ===========================================================================

  // A store whose miss was taken may run again only after the install of its
  // own line or after the park time-out. An install between its lookup and
  // its park wakes it at once.
  logic        [1:0] miss_parked;
  line_addr_t        miss_line_q    [          2];
  int unsigned       miss_park_cycle[          2];
  int unsigned       install_cycle  [line_addr_t];
  logic              wake_check;
  int unsigned       store_passes;
  int unsigned       store_misses;
  int unsigned       early_passes;

  always @(posedge clk) begin
    if (!rst_n) begin
      miss_parked = '0;
    end else begin
      if (line_wake_valid) begin
        install_cycle[line_wake_addr] = cycle;
        for (int unsigned t = 0; t < 2; t++) begin
          if (miss_parked[t] && miss_line_q[t] == line_wake_addr) miss_parked[t] = 1'b0;
        end
      end
      if (wake_check && lookup_valid[LookupSt]) begin
        thread_t thread;
        thread = thread_t'(way_of(lookup_req[LookupSt].addr));
        store_passes++;
        if (miss_parked[thread] && cycle - miss_park_cycle[thread] < 60) begin
          $display("FAIL unit-core: thread %0d ran a store again before line %h was installed",
                   thread, miss_line_q[thread]);
          early_passes++;
          errors++;
        end
        miss_parked[thread] = 1'b0;
      end
      if (wake_check && miss_valid_q[LookupSt] && miss_accept[LookupSt]) begin
        line_addr_t line;
        line = miss_q[LookupSt].addr[PaddrBits-1:OffsetBits];
        store_misses++;
        if (!(install_cycle.exists(line) && cycle - 1 - install_cycle[line] <= 3)) begin
          miss_parked[miss_q[LookupSt].thread] = 1'b1;
          miss_line_q[miss_q[LookupSt].thread] = line;
          miss_park_cycle[miss_q[LookupSt].thread] = cycle - 1;
        end
      end
    end
  end

  // The race case installs its line right after the store's lookup, so that
  // the install falls between the lookup and the park
  logic        race_armed;
  line_addr_t  race_line;
  int unsigned race_cycle;

  always @(posedge clk) begin
    if (rst_n && race_armed && lookup_valid[LookupSt]
        && lookup_req[LookupSt].addr == race_line) begin
      line_state_t state;
      state = '0;
      state.valid = 1'b1;
      state.excl = 1'b1;
      states[set_of(race_line)][way_of(race_line)] <= state;
      race_cycle = cycle;
      race_armed <= 1'b0;
      line_wake(race_line);
    end
  end

  // Accept cycle of a directed load and perform cycle of a directed store
  int unsigned direct_load_cycle;
  int unsigned direct_store_cycle;

  always @(posedge clk) begin
    if (rst_n && direct_ports) begin
      if (ld_req_valid[0] && ld_req_ready[0]) direct_load_cycle = cycle;
      if (update_valid[UpdateSt] && update[UpdateSt].kind == UPD_SET_WRITE) begin
        direct_store_cycle = cycle;
      end
    end
  end

  // Longest refusal run of a store data buffer port
  int unsigned sdb_refused_run     [2];
  int unsigned sdb_refused_longest;

  always @(posedge clk) begin
    if (!rst_n) begin
      sdb_refused_run[0] = 0;
      sdb_refused_run[1] = 0;
    end else begin
      sdb_refused_run[0] = sdb_rd_valid && !sdb_rd_grant ? sdb_refused_run[0] + 1 : 0;
      sdb_refused_run[1] = sdb_wr_valid && !sdb_wr_grant ? sdb_refused_run[1] + 1 : 0;
      for (int unsigned p = 0; p < 2; p++) begin
        if (sdb_refused_run[p] > sdb_refused_longest) sdb_refused_longest = sdb_refused_run[p];
      end
    end
  end

  // Longest drain of a whole-line read
  int unsigned drain_run;
  int unsigned drain_longest;

  always @(posedge clk) begin
    if (!rst_n || !line_drain.valid) begin
      drain_run = 0;
    end else begin
      drain_run++;
      if (drain_run > drain_longest) drain_longest = drain_run;
    end
  end

  // ===========================================================================
  // Sequence helpers
  // ===========================================================================

  function automatic int unsigned buffered(int unsigned set, int unsigned way);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < Cfg.StoreBufferEntries; i++) begin
      if (sdb_slot[i].valid && sdb_slot[i].set == set_t'(set)
          && sdb_slot[i].way == way_t'(way)) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic tx_op(thread_t thread, store_op_e op);
    op_req = '0;
    op_req.thread = thread;
    op_req.op = op;
    op_pending = 1'b1;
    @(posedge clk);
    while (op_pending) @(posedge clk);
    while (!txop_done[thread]) @(posedge clk);
  endtask

  task automatic wait_quiet();
    repeat (8) @(posedge clk);
    while (thread_loads[0] + thread_loads[1] != 0 || store_empty != 2'b11
           || miss_queue.size() != 0 || install_busy) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // One full store driven outside the random traffic
  task automatic store_word(thread_t thread, int unsigned set, int unsigned way, int unsigned word,
                            word_t data);
    op_req = '0;
    op_req.thread = thread;
    op_req.op = OP_ST;
    op_req.addr = {line_addr(set, way), 3'(word), 3'd0};
    op_req.data = data;
    op_req.mask = 8'hFF;
    op_pending = 1'b1;
    @(posedge clk);
    while (!(st_req_valid && st_req_ready[thread])) @(posedge clk);
    op_pending = 1'b0;
  endtask

  // One load of thread 1 on port 0, driven outside the random traffic. The
  // store, when given, is presented offset cycles after the load.
  task automatic direct_load(paddr_t addr, logic with_store, int offset, store_req_t store);
    load_req_t request;
    request.thread = 1'b1;
    request.id = load_id_t'(next_id[0]);
    request.addr = addr;
    request.size = SIZE_8;
    next_id[0]++;
    direct_load_cycle = 0;
    direct_store_cycle = 0;
    direct_ports = 1'b1;
    @(posedge clk);
    ld_req[0] <= request;
    st_req <= store;
    for (int step = -1; step <= 1; step++) begin
      ld_req_valid <= {1'b0, step == 0};
      st_req_valid <= with_store && step == offset;
      @(posedge clk);
    end
    ld_req_valid <= '0;
    st_req_valid <= 1'b0;
    repeat (4) @(posedge clk);
    direct_ports = 1'b0;
  endtask

  task automatic arm_injection(logic [1:0] bits, int unsigned pos0, int unsigned pos1);
    inject.target <= INJ_DATA;
    inject.bits   <= bits;
    inject.pos0   <= 7'(pos0);
    inject.pos1   <= 7'(pos1);
    inject_valid  <= 1'b1;
  endtask

  // The flipped word is found from the bank write that took it
  always @(posedge clk) begin
    if (inject_valid && inject_done) begin
      inject_valid <= 1'b0;
    end
  end

  task automatic read_back();
    for (int unsigned set = 0; set < TestSets; set++) begin
      for (int unsigned way = 0; way < TestWays; way++) begin
        if (!states[set][way].valid) continue;
        line_rd_valid[LineReadMshr] <= 1'b1;
        line_rd[LineReadMshr].kind  <= LINE_RD_EVICT;
        line_rd[LineReadMshr].set   <= set_t'(set);
        line_rd[LineReadMshr].way   <= way_t'(way);
        line_rd[LineReadMshr].addr  <= line_addr(set, way);
        @(posedge clk);
        while (!line_rd_ready[LineReadMshr]) @(posedge clk);
        line_rd_valid[LineReadMshr] <= 1'b0;
        while (!line_rd_rsp_valid[LineReadMshr]) @(posedge clk);
        for (int unsigned w = 0; w < LineWords; w++) begin
          if (poisoned[set][way][w]) begin
            if (!line_rd_rsp[LineReadMshr].poison[w]) begin
              $display("FAIL unit-core: line %0d/%0d word %0d lost its poison", set, way, w);
              errors++;
            end
          end else if (line_rd_rsp[LineReadMshr].data[64*w+:64] != ref_mem[set][way][w]
                       || line_rd_rsp[LineReadMshr].poison[w]) begin
            $display("FAIL unit-core: line %0d/%0d word %0d holds %h expected %h", set, way, w,
                     line_rd_rsp[LineReadMshr].data[64*w+:64], ref_mem[set][way][w]);
            errors++;
          end
        end
        @(posedge clk);
      end
    end
  endtask

  function automatic void check_pending(string phase);
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned t = 0; t < 2; t++) begin
        for (int unsigned i = 0; i < 64; i++) begin
          if (outstanding[p][t][i].valid) begin
            $display("FAIL unit-core: %s: load port %0d thread %0d id %0d never answered", phase,
                     p, t, i);
            errors++;
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Phases
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    traffic = 1'b0;
    direct_ports = 1'b0;
    stores_on = 1'b1;
    loads_on = 2'b11;
    conflict_mode = 1'b0;
    aborted_count = 0;
    rollbacks = 0;
    flash_q = '0;
    op_pending = 1'b0;
    op_req = '0;
    share_on = 1'b0;
    share_wake = 1'b0;
    share_check = 1'b0;
    share_thread = '0;
    share_last = '0;
    share_lookups = 0;
    share_repeats = 0;
    copy_checks = 0;
    copy_wait_checks = 0;
    snoop_wakes_on = 1'b0;
    hold_lock = '0;
    read_only_way = 0;
    model_on = 1'b1;
    refuse_all = 1'b0;
    accept_all = 1'b0;
    bank_mode = 1'b0;
    bank_word[0] = 0;
    bank_word[1] = 0;
    wake_check = 1'b0;
    store_passes = 0;
    store_misses = 0;
    early_passes = 0;
    race_armed = 1'b0;
    race_line = '0;
    race_cycle = 0;
    drain_longest = 0;
    load_percent = 95;
    store_percent = 100;
    rst_n = 1'b0;
    ld_req_valid = '0;
    ld_req = '0;
    st_req_valid = 1'b0;
    st_req = '0;
    line_rd_valid = '0;
    line_rd = '0;
    line_wr_valid = 1'b0;
    line_wr = '0;
    inject_valid = 1'b0;
    inject = '0;
    ras_ctrl = '0;
    ras_ctrl.scrub_interval = 16'd64;
    thread_state = '0;
    txop_pending = '0;
    aborts = 0;
    commits = 0;
    miss_count = 0;
    copy_count = 0;
    wake_count = 0;
    ok_count = 0;
    replay_count = 0;
    poison_count = 0;
    st_count = 0;
    late_count = 0;
    event_count = 0;
    ue_count = 0;
    for (int unsigned p = 0; p < 2; p++) begin
      ld_count[p] = 0;
      next_id[p] = 0;
      thread_loads[p] = 0;
      for (int unsigned t = 0; t < 2; t++) begin
        for (int unsigned i = 0; i < 64; i++) begin
          outstanding[p][t][i].valid = 1'b0;
        end
      end
    end
    for (int unsigned s = 0; s < Sets; s++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        states[s][w] = '0;
        tags[s][w]   = '0;
      end
    end
    for (int unsigned s = 0; s < TestSets; s++) begin
      for (int unsigned w = 0; w < TestWays; w++) begin
        for (int unsigned i = 0; i < LineWords; i++) begin
          ref_mem[s][w][i]  = initial_word(s, w, i);
          spec_mem[s][w][i] = initial_word(s, w, i);
          poisoned[s][w][i] = 1'b0;
        end
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int unsigned s = 0; s < TestSets; s++) begin
      for (int unsigned w = 0; w < TestWays; w++) begin
        install(s, w);
      end
    end
    ras_ctrl.scrub_enable = 1'b1;

    // Hit stream at full rate
    traffic = 1'b1;
    repeat (TrafficCycles) @(posedge clk);
    traffic = 1'b0;
    wait_quiet();
    check_pending("hits");
    $display("unit-core: hits: %0d loads (%0d ok, %0d replay, %0d late), %0d stores, %0d cycles",
             ld_count[0] + ld_count[1], ok_count, replay_count, late_count, st_count,
             TrafficCycles);
    $display("unit-core: hits: %.2f loads and %.2f stores per cycle",
             real'(ok_count) / TrafficCycles, real'(st_count) / TrafficCycles);

    // Store slot sharing: a store of each thread parks on a locked line, both
    // queues fill behind it, and one wake frees them while both threads keep
    // storing every cycle. From then on the store lookups must alternate.
    hold_lock[2].valid = 1'b1;
    hold_lock[2].addr  = line_addr(ShareSet, 0);
    hold_lock[3].valid = 1'b1;
    hold_lock[3].addr  = line_addr(ShareSet, 1);
    store_word(0, ShareSet, 0, 1, {$urandom, $urandom});
    store_word(1, ShareSet, 1, 1, {$urandom, $urandom});
    share_on = 1'b1;
    repeat (16) @(posedge clk);
    if (st_req_ready != 2'b00) begin
      $display("FAIL unit-core: slot sharing: store queues not full behind the locked line");
      errors++;
    end
    hold_lock   = '0;
    share_wake  = 1'b1;
    share_check = 1'b1;
    @(posedge clk);
    share_wake = 1'b0;
    repeat (ShareCycles - 1) @(posedge clk);
    share_check = 1'b0;
    share_on = 1'b0;
    wait_quiet();
    $display("unit-core: slot sharing: %0d store lookups, %0d repeats of a thread", share_lookups,
             share_repeats);
    if (share_lookups < ShareCycles - 4 || share_repeats != 0) begin
      $display("FAIL unit-core: slot sharing: the threads did not take the store pipe in turn");
      errors++;
    end

    // Misses: read-only lines are dropped and come back through the model
    traffic = 1'b1;
    store_percent = 30;
    for (int unsigned i = 0; i < 200; i++) begin
      int unsigned set;
      int unsigned way;
      repeat (20) @(posedge clk);
      set = $urandom_range(TestSets - 1);
      way = 2 + $urandom_range(1);
      if (!install_busy) states[set][way] = '0;
    end
    traffic = 1'b0;
    wait_quiet();
    check_pending("misses");
    $display("unit-core: misses: %0d misses, %0d wakes", miss_count, wake_count);

    // Store misses: the store ways are dropped in a quiet cycle and every
    // store runs against lines that come back one at a time
    begin
      int unsigned stores_before;
      stores_before = st_count;
      store_percent = 100;
      loads_on = 2'b00;
      wake_check = 1'b1;
      for (int unsigned round = 0; round < 10; round++) begin
        for (int unsigned set = 0; set < TestSets; set++) begin
          states[set][0] = '0;
          states[set][1] = '0;
        end
        traffic = 1'b1;
        repeat (300) @(posedge clk);
        traffic = 1'b0;
        wait_quiet();
      end
      wake_check = 1'b0;
      loads_on   = 2'b11;
      check_pending("store misses");
      $display("unit-core: store misses: %0d stores, %0d misses, %0d passes (%.2f per store)",
               st_count - stores_before, store_misses, store_passes,
               real'(store_passes) / real'(st_count - stores_before));
    end

    // A refused store miss runs again on the next MSHR wake, with no install
    // of its line
    begin
      int unsigned woken;
      model_on   = 1'b0;
      refuse_all = 1'b1;
      repeat (2) @(posedge clk);
      states[6][1] = '0;
      store_word(1, 6, 1, 3, {$urandom, $urandom});
      while (!miss_valid[LookupSt]) @(posedge clk);
      repeat (12) @(posedge clk);
      refuse_all = 1'b0;
      share_wake = 1'b1;
      @(posedge clk);
      share_wake = 1'b0;
      woken = cycle;
      while (!(lookup_valid[LookupSt] && lookup_req[LookupSt].addr == line_addr(
          6, 1
      )) && cycle - woken < 40) begin
        @(posedge clk);
      end
      $display("unit-core: refused store: run again %0d cycles after the MSHR wake", cycle - woken);
      if (cycle - woken > 4) begin
        $display("FAIL unit-core: refused store not run again on the MSHR wake");
        errors++;
      end
      model_on = 1'b1;
      wait_quiet();
    end

    // An install between a store's lookup and its park wakes it at once
    begin
      int unsigned performed;
      model_on   = 1'b0;
      accept_all = 1'b1;
      repeat (2) @(posedge clk);
      states[8][0] = '0;
      race_line = line_addr(8, 0);
      race_armed = 1'b1;
      store_word(0, 8, 0, 5, {$urandom, $urandom});
      performed = 0;
      for (int unsigned i = 0; i < 100 && performed == 0; i++) begin
        @(posedge clk);
        if (update_valid[UpdateSt] && update[UpdateSt].set == set_t'(8)
            && update[UpdateSt].way == way_t'(0)) begin
          performed = cycle;
        end
      end
      $display("unit-core: install race: store performed %0d cycles after the install",
               performed - race_cycle);
      if (race_armed || performed == 0 || performed - race_cycle > 12) begin
        $display("FAIL unit-core: install race: store not performed after its install");
        errors++;
      end
      miss_queue.delete();
      accept_all = 1'b0;
      model_on   = 1'b1;
      wait_quiet();
    end

    // Drain bound: loads keep the banks of two partial stores busy in every
    // cycle while a whole-line read of their line waits for them
    begin
      int unsigned waited;
      if (!states[4][1].valid) install(4, 1);
      for (int unsigned set = 0; set < TestSets; set += 2) begin
        for (int unsigned way = 2; way < TestWays; way++) begin
          if (!states[set][way].valid) install(set, way);
        end
      end
      load_percent = 100;
      stores_on = 1'b0;
      bank_word[0] = 2;
      bank_word[1] = 6;
      bank_mode = 1'b1;
      traffic = 1'b1;
      repeat (20) @(posedge clk);
      op_req = '0;
      op_req.thread = 1;
      op_req.op = OP_ST;
      op_req.addr = {line_addr(4, 1), 3'd2, 3'd0};
      op_req.data = {$urandom, $urandom};
      op_req.mask = 8'h0F;
      op_pending = 1'b1;
      @(posedge clk);
      while (!(st_req_valid && st_req_ready[1])) @(posedge clk);
      op_req.addr = {line_addr(4, 1), 3'd6, 3'd0};
      op_req.data = {$urandom, $urandom};
      op_req.mask = 8'h3C;
      @(posedge clk);
      while (!(st_req_valid && st_req_ready[1])) @(posedge clk);
      op_pending = 1'b0;
      waited = 0;
      while (buffered(
          4, 1
      ) < 2 && waited < 50) begin
        @(posedge clk);
        waited++;
      end
      if (buffered(4, 1) < 2) begin
        $display("FAIL unit-core: drain: the stores did not reach the store data buffer");
        errors++;
      end
      repeat (4) @(posedge clk);
      drain_longest = 0;
      line_rd_valid[LineReadMshr] <= 1'b1;
      line_rd[LineReadMshr].kind  <= LINE_RD_EVICT;
      line_rd[LineReadMshr].set   <= set_t'(4);
      line_rd[LineReadMshr].way   <= way_t'(1);
      line_rd[LineReadMshr].addr  <= line_addr(4, 1);
      @(posedge clk);
      while (!line_rd_ready[LineReadMshr]) @(posedge clk);
      line_rd_valid[LineReadMshr] <= 1'b0;
      waited = 0;
      while (!line_rd_rsp_valid[LineReadMshr] && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      $display("unit-core: drain: %0d cycles under loads on its banks", drain_longest);
      if (waited >= 2000 || drain_longest > DrainBound) begin
        $display("FAIL unit-core: drain took %0d cycles, bound %0d", drain_longest, DrainBound);
        errors++;
      end else begin
        for (int unsigned w = 0; w < LineWords; w++) begin
          if (line_rd_rsp[LineReadMshr].data[64*w+:64] != ref_mem[4][1][w]) begin
            $display("FAIL unit-core: drain: word %0d holds %h expected %h", w,
                     line_rd_rsp[LineReadMshr].data[64*w+:64], ref_mem[4][1][w]);
            errors++;
          end
        end
      end
      traffic = 1'b0;
      bank_mode = 1'b0;
      stores_on = 1'b1;
      load_percent = 95;
      wait_quiet();
      check_pending("drain");
    end

    // A sibling's untracked store performed one cycle ahead of a tracked
    // store to the same line makes the line dirty after the tracked store's
    // state read. The tracked store must still start a clean copy.
    begin
      int unsigned copies_before;
      store_req_t  request;
      wait_quiet();
      if (!states[12][0].valid) install(12, 0);
      states[12][0].dirty = 1'b0;
      tx_op(0, OP_TXBEGIN);
      copies_before = copy_count;
      request = '0;
      request.op = OP_ST;
      request.mask = 8'hFF;
      request.thread = 1;
      request.addr = {line_addr(12, 0), 3'd7, 3'd0};
      request.data = {$urandom, $urandom};
      script.push_back(request);
      request.thread = 0;
      request.addr   = {line_addr(12, 0), 3'd0, 3'd0};
      request.data   = {$urandom, $urandom};
      script.push_back(request);
      while (script.size() != 0) @(posedge clk);
      wait_quiet();
      $display("unit-core: sibling store ahead: %0d clean copies", copy_count - copies_before);
      if (copy_count != copies_before + 1) begin
        $display("FAIL unit-core: no clean copy for a tracked store behind a sibling store");
        errors++;
      end
      tx_op(0, OP_TXEND);
      wait_quiet();
    end

    // A store parked on an interlocked line is passed over by MSHR store wakes,
    // which end other causes, and runs again once the interlock is released
    begin
      int unsigned passes;
      int unsigned wakes;
      wait_quiet();
      if (!states[ShareSet][0].valid) install(ShareSet, 0);
      hold_lock[2].valid = 1'b1;
      hold_lock[2].addr  = line_addr(ShareSet, 0);
      passes = 0;
      wakes = 0;
      fork
        store_word(0, ShareSet, 0, 3, {$urandom, $urandom});
      join_none
      repeat (40) begin
        @(posedge clk);
        passes += lookup_valid[LookupSt] && lookup_req[LookupSt].addr == line_addr(ShareSet, 0);
        if (cycle % 4 == 0) begin
          share_wake = 1'b1;
          wakes++;
        end else begin
          share_wake = 1'b0;
        end
      end
      share_wake = 1'b0;
      hold_lock = '0;
      repeat (8) begin
        @(posedge clk);
        passes += lookup_valid[LookupSt] && lookup_req[LookupSt].addr == line_addr(ShareSet, 0);
      end
      wait_quiet();
      $display("unit-core: interlocked store: %0d store pipe passes under %0d MSHR wakes", passes, wakes);
      if (passes != 2) begin
        $display("FAIL unit-core: a store parked on an interlock ran %0d times, once before and once after the release expected",
                 passes);
        errors++;
      end
    end

    // A plain store of thread 0 meets thread 1's escalation hold on a line in
    // thread 1's read set, and the hold ends by the holder's commit at the
    // edge after the store's S1 or S2 cycle. No wake event is sent, so the
    // store must run again from the state it sees, well before the park
    // time-out.
    for (int unsigned variant = 0; variant < 2; variant++) begin
      logic        in_s2;
      int unsigned changed;
      int unsigned performed;
      in_s2 = variant[0];
      wait_quiet();
      if (!states[14][1].valid) install(14, 1);
      tx_op(1, OP_TXBEGIN);
      states[14][1].rd[1] = 1'b1;
      thread_state[1].escalated <= 1'b1;
      thread_state[1].window_closed <= 1'b0;
      @(posedge clk);
      fork
        store_word(0, 14, 1, 2, {$urandom, $urandom});
      join_none
      while (!(in_s2 ? (u_req.u_store.s2_valid_q && u_req.u_store.s2_q.thread == 0)
                     : (u_req.u_store.s1_valid_q && u_req.u_store.s1_q.thread == 0))) begin
        @(posedge clk);
      end
      @(posedge clk);
      changed = cycle;
      thread_state[1].escalated <= 1'b0;
      thread_state[1].active <= 1'b0;
      thread_state[1].depth <= '0;
      states[14][1].rd[1] = 1'b0;
      performed = 0;
      while (performed == 0 && cycle < changed + 40) begin
        @(posedge clk);
        if (u_req.u_store.sdb_push_valid_o && u_req.u_store.thread == 0
            && u_req.u_store.line == line_addr(14, 1)) begin
          performed = cycle;
        end
      end
      $display("unit-core: hold end in %s: store performed %0d cycles after the commit",
               in_s2 ? "S2" : "S1", performed - changed);
      if (performed == 0 || performed > changed + 16) begin
        $display("FAIL unit-core: a store held by the sibling's escalation was not run again after the hold ended in its %s cycle",
                 in_s2 ? "S2" : "S1");
        errors++;
      end
      wait_quiet();
    end

    // Transactions of thread 0 with clean copies, thread 1 untracked
    traffic = 1'b1;
    snoop_wakes_on = 1'b1;
    store_percent = 60;
    for (int unsigned i = 0; i < 100; i++) begin
      loads_on[0] = 1'b0;
      while (thread_loads[0] != 0) @(posedge clk);
      tx_op(0, OP_TXBEGIN);
      loads_on[0] = 1'b1;
      repeat ($urandom_range(60, 10)) @(posedge clk);
      loads_on[0] = 1'b0;
      while (thread_loads[0] != 0) @(posedge clk);
      tx_op(0, OP_TXEND);
      loads_on[0] = 1'b1;
    end
    traffic = 1'b0;
    snoop_wakes_on = 1'b0;
    wait_quiet();
    check_pending("transactions");
    $display(
        "unit-core: transactions: %0d commits, %0d clean copies, %0d snoop wakes during a copy",
        commits, copy_count, copy_wait_checks);
    if (copy_checks == 0 || copy_wait_checks == 0) begin
      $display("FAIL unit-core: no clean copy for the parking checks");
      errors++;
    end

    // Conflicts: thread 1 reads the lines that thread 0 writes in its
    // transactions and stores next to them
    traffic = 1'b1;
    conflict_mode = 1'b1;
    store_percent = 50;
    for (int unsigned i = 0; i < 200; i++) begin
      loads_on[0] = 1'b0;
      while (thread_loads[0] != 0) @(posedge clk);
      tx_op(0, OP_TXBEGIN);
      loads_on[0] = 1'b1;
      repeat ($urandom_range(60, 10)) @(posedge clk);
      loads_on[0] = 1'b0;
      while (thread_loads[0] != 0) @(posedge clk);
      tx_op(0, OP_TXEND);
      loads_on[0] = 1'b1;
    end
    traffic = 1'b0;
    wait_quiet();
    conflict_mode = 1'b0;
    check_pending("conflicts");
    $display("unit-core: conflicts: %0d commits, %0d rollbacks, %0d aborted loads", commits,
             rollbacks, aborted_count);

    // Single-bit errors under traffic
    traffic = 1'b1;
    store_percent = 60;
    for (int unsigned i = 0; i < 100; i++) begin
      arm_injection(2'b01, $urandom_range(71), 0);
      repeat (50) @(posedge clk);
    end
    traffic = 1'b0;
    wait_quiet();
    check_pending("single-bit errors");
    $display("unit-core: single-bit errors: %0d events, %0d late loads", event_count, late_count);

    // Double-bit error in a clean line: invalidated and fetched again
    traffic = 1'b0;
    wait_quiet();
    arm_injection(2'b11, 3, 17);
    states[5][2] = '0;
    traffic = 1'b1;
    stores_on = 1'b0;
    read_only_way = 2;
    repeat (400) @(posedge clk);
    traffic = 1'b0;
    read_only_way = 0;
    wait_quiet();
    check_pending("double-bit clean");

    // Double-bit error in a dirty line: poisoned in place
    begin
      arm_injection(2'b11, 5, 40);
      op_req = '0;
      op_req.thread = 0;
      op_req.op = OP_ST;
      op_req.addr = {line_addr(7, 0), 3'd2, 3'd0};
      op_req.data = 64'h0123_4567_89AB_CDEF;
      op_req.mask = 8'hFF;
      op_pending = 1'b1;
      @(posedge clk);
      while (!(st_req_valid && st_req_ready[0])) @(posedge clk);
      op_pending = 1'b0;
      wait_quiet();
      if (inject_valid) begin
        $display("FAIL unit-core: injection not taken by the store");
        errors++;
      end
      poisoned[7][0][2] = 1'b1;
      traffic = 1'b1;
      repeat (2000) @(posedge clk);
      traffic = 1'b0;
      wait_quiet();
      check_pending("double-bit dirty");
    end

    // Double-bit error in a clean line that a store of the sibling makes
    // dirty in T+1, T+2 or T+3 of the load that finds the error. The line
    // must keep the store. A line made dirty before the correction stage
    // takes the dirty-line policy, so the load returns LD_POISON and the
    // word is poisoned in place. A store of the correction cycle itself may
    // instead replay the load, and its next read finds the line dirty.
    for (int unsigned delay = 1; delay <= 3; delay++) begin
      int unsigned set;
      int unsigned ue_before;
      int unsigned poison_before;
      store_req_t  store;
      set = 15 + delay;
      wait_quiet();
      ras_ctrl.scrub_enable = 1'b0;
      states[set][0] = '0;
      arm_injection(2'b11, 14, 41);
      install(set, 0);
      wait_quiet();
      if (inject_valid) begin
        $display("FAIL unit-core: injection not taken by the install of line %0d/0", set);
        errors++;
      end
      ue_before = ue_count;
      poison_before = poison_count;
      poisoned[set][0][0] = 1'b1;
      store = '0;
      store.thread = 1'b0;
      store.op = OP_ST;
      store.addr = {line_addr(set, 0), 3'd1, 3'd0};
      store.data = {$urandom, $urandom};
      store.mask = 8'hFF;
      direct_load({line_addr(set, 0), 6'd0}, 1'b1, int'(delay) - 2, store);
      wait_quiet();
      if (direct_load_cycle == 0 || direct_store_cycle != direct_load_cycle + delay) begin
        $display(
            "FAIL unit-core: store in T+%0d: load accepted in cycle %0d, store performed in %0d",
            delay, direct_load_cycle, direct_store_cycle);
        errors++;
      end
      if (ue_count != ue_before + 1) begin
        $display("FAIL unit-core: store in T+%0d: %0d uncorrectable words logged, 1 expected",
                 delay, ue_count - ue_before);
        errors++;
      end
      if (delay < 3 && poison_count != poison_before + 1) begin
        $display(
            "FAIL unit-core: store in T+%0d: the load of the bad word did not return LD_POISON",
            delay);
        errors++;
      end
      $display("unit-core: store in T+%0d of a clean-line error: line valid %0d dirty %0d", delay,
               states[set][0].valid, states[set][0].dirty);
      if (!states[set][0].valid || !states[set][0].dirty) begin
        $display(
            "FAIL unit-core: store in T+%0d of a clean-line error: the line and its store were dropped",
            delay);
        errors++;
        poisoned[set][0][0] = 1'b0;
      end else begin
        ue_before = ue_count;
        poison_before = poison_count;
        direct_load({line_addr(set, 0), 6'd0}, 1'b0, 0, '0);
        wait_quiet();
        if (poison_count != poison_before + 1) begin
          $display(
              "FAIL unit-core: store in T+%0d: the bad word of the kept line did not read poisoned",
              delay);
          errors++;
        end
        if (delay < 3 && ue_count != ue_before) begin
          $display("FAIL unit-core: store in T+%0d: the bad word was not poisoned in place", delay);
          errors++;
        end
      end
      ras_ctrl.scrub_enable = 1'b1;
    end
    stores_on = 1'b1;

    // Scrubber: uncorrectable words in a clean line, a dirty line and a
    // write-set line, found with no accesses running
    begin
      int unsigned ue_before;
      int unsigned rollbacks_before;
      stores_on = 1'b0;
      wait_quiet();
      ue_before = ue_count;
      rollbacks_before = rollbacks;

      states[5][3] = '0;
      arm_injection(2'b11, 9, 30);
      install(5, 3);
      wait_quiet();

      arm_injection(2'b11, 2, 50);
      store_word(1, 9, 1, 4, 64'h5555_aaaa_1234_5678);
      wait_quiet();
      poisoned[9][1][4] = 1'b1;

      tx_op(0, OP_TXBEGIN);
      arm_injection(2'b11, 11, 60);
      store_word(0, 11, 0, 6, 64'h0f0f_f0f0_7777_8888);
      wait_quiet();

      ras_ctrl.scrub_interval = 16'd1;
      repeat (12000) @(posedge clk);
      ras_ctrl.scrub_interval = 16'd64;
      if (states[5][3].valid) begin
        $display("FAIL unit-core: scrub left the clean line with a bad word valid");
        errors++;
      end
      if (!states[9][1].valid || rollbacks != rollbacks_before + 1 || states[11][0].valid) begin
        $display(
            "FAIL unit-core: scrub: dirty line valid %0d, %0d rollbacks, write-set line valid %0d",
            states[9][1].valid, rollbacks - rollbacks_before, states[11][0].valid);
        errors++;
      end
      if (ue_count < ue_before + 3) begin
        $display("FAIL unit-core: scrub logged %0d uncorrectable words", ue_count - ue_before);
        errors++;
      end
      tx_op(0, OP_TXEND);
      $display("unit-core: scrub: %0d uncorrectable words, %0d rollbacks", ue_count - ue_before,
               rollbacks - rollbacks_before);
    end
    stores_on = 1'b1;

    // Buffer writes under loads on their banks, with no line read waiting
    begin
      int unsigned waited;
      if (!states[6][1].valid) install(6, 1);
      for (int unsigned set = 0; set < TestSets; set += 2) begin
        for (int unsigned way = 2; way < TestWays; way++) begin
          if (!states[set][way].valid) install(set, way);
        end
      end
      stores_on = 1'b0;
      wait_quiet();
      load_percent = 100;
      bank_word[0] = 2;
      bank_word[1] = 6;
      bank_mode = 1'b1;
      traffic = 1'b1;
      repeat (20) @(posedge clk);

      sdb_refused_longest = 0;
      op_req = '0;
      op_req.thread = 1;
      op_req.op = OP_ST;
      op_req.addr = {line_addr(6, 1), 3'd2, 3'd0};
      op_req.data = {$urandom, $urandom};
      op_req.mask = 8'hF0;
      op_pending = 1'b1;
      @(posedge clk);
      while (!(st_req_valid && st_req_ready[1])) @(posedge clk);
      op_req.addr = {line_addr(6, 1), 3'd6, 3'd0};
      op_req.data = {$urandom, $urandom};
      op_req.mask = 8'hFF;
      @(posedge clk);
      while (!(st_req_valid && st_req_ready[1])) @(posedge clk);
      op_pending = 1'b0;
      repeat (2) @(posedge clk);

      waited = 0;
      while ((store_empty[1] == 1'b0 || buffered(
          6, 1
      ) != 0) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      $display("unit-core: buffer writes: %0d cycles, longest refusal run %0d", waited,
               sdb_refused_longest);
      if (waited >= 2000 || sdb_refused_longest > SdbRefusals) begin
        $display("FAIL unit-core: buffer writes took %0d cycles, refused %0d in a row, bound %0d",
                 waited, sdb_refused_longest, SdbRefusals);
        errors++;
      end
      traffic = 1'b0;
      bank_mode = 1'b0;
      stores_on = 1'b1;
      load_percent = 95;
      wait_quiet();
      check_pending("buffer writes");
    end

    // Final contents
    read_back();
    $display("unit-core: %0d poisoned loads, %0d error events, %0d aborts", poison_count,
             event_count, aborts);
    if (rollbacks == 0 || aborted_count == 0) begin
      $display("FAIL unit-core: the conflict phase aborted nothing");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS unit-core");
    end else begin
      $display("FAIL unit-core: %0d errors", errors);
    end
    $finish;
  end

endmodule
