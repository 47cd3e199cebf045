// =============================================================================
// tb_mshr_held.sv : Fills of other sets past a held set
// =============================================================================

// The testbench reads only the outputs that it checks.
// verilator lint_off UNUSEDSIGNAL

module tb_mshr_held;

  import stv_pkg::*;

  localparam stv_cfg_t Cfg = StvDefaultCfg;
  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned HeldSet = 5;
  localparam int unsigned DirtySet = 9;
  localparam int unsigned FreeSet = 120;
  localparam int unsigned SecondFreeSet = 121;
  localparam int unsigned HomeLatency = 12;
  localparam int unsigned SecondMissGap = 200;
  // Fill to wake of a line that needs no victim, with margin
  localparam int unsigned FreeInstallBound = 60;
  localparam int unsigned ReleaseBound = 400;
  localparam int unsigned MaxCycles = 5000;

  `include "tb_mshr_base.svh"

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic           [            2:0] miss_valid;
  miss_req_t      [            2:0] miss;
  logic           [            2:0] miss_accept;
  lookup_rsp_t    [            2:0] lookup_rsp;
  vb_lookup_rsp_t [            2:0] vb_lookup_rsp;
  logic           [            1:0] wake_valid;
  load_wake_t     [            1:0] wake;
  logic           [            1:0] wake_ready;
  logic                             store_wake;
  logic                             line_wake_valid;
  line_addr_t                       line_wake_addr;
  logic                             copy_ready;
  line_lock_t     [  LockSlots-1:0] lock;
  logic                             victim_valid;
  victim_req_t                      victim;
  logic                             victim_ready;
  logic                             victim_rsp_valid;
  victim_rsp_t                      victim_rsp;
  logic                             update_valid;
  line_update_t                     update;
  logic                             line_rd_valid;
  line_read_req_t                   line_rd;
  logic                             line_wr_valid;
  line_write_req_t                  line_wr;
  logic                             line_wr_done;
  logic                             line_rd_done;
  logic                             wb_open;
  logic                             wb_alloc_valid;
  wb_alloc_t                        wb_alloc;
  line_addr_t                       search_poll_addr;
  logic                             sig_insert_valid;
  sig_insert_t                      sig_insert;
  logic                             vb_insert_valid;
  vb_insert_t                       vb_insert;
  logic                             vb_read_valid;
  line_addr_t                       vb_read_addr;
  logic                             req_valid;
  fab_req_t                         req;
  logic                             rdat_valid;
  fab_rdat_t                        rdat;
  logic                             abort_valid;
  abort_req_t                       abort_req;

  stv_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .miss_valid_i       (miss_valid),
      .miss_i             (miss),
      .miss_accept_o      (miss_accept),
      .lookup_rsp_i       (lookup_rsp),
      .vb_lookup_rsp_i    (vb_lookup_rsp),
      .wake_valid_o       (wake_valid),
      .wake_o             (wake),
      .wake_ready_i       (wake_ready),
      .store_wake_o       (store_wake),
      .line_wake_valid_o  (line_wake_valid),
      .line_wake_addr_o   (line_wake_addr),
      .copy_valid_i       (1'b0),
      .copy_i             ('0),
      .copy_ready_o       (copy_ready),
      .copy_live_i        (1'b0),
      .copy_done_o        (),
      .copy_keep_i        ('0),
      .lock_o             (lock),
      .snp_set_lock_i     ('0),
      .victim_valid_o     (victim_valid),
      .victim_o           (victim),
      .victim_ready_i     (victim_ready),
      .victim_rsp_valid_i (victim_rsp_valid),
      .victim_rsp_i       (victim_rsp),
      .flush_valid_i      (1'b0),
      .flush_set_i        ('0),
      .flush_way_i        ('0),
      .update_valid_o     (update_valid),
      .update_o           (update),
      .update_all_valid_i ('0),
      .update_all_i       ('0),
      .line_rd_valid_o    (line_rd_valid),
      .line_rd_o          (line_rd),
      .line_rd_ready_i    (1'b1),
      .line_rd_rsp_valid_i(line_rd_done),
      .line_rd_rsp_i      ('0),
      .line_wr_valid_o    (line_wr_valid),
      .line_wr_o          (line_wr),
      .line_wr_ready_i    (1'b1),
      .line_wr_done_i     (line_wr_done),
      .wb_alloc_valid_o   (wb_alloc_valid),
      .wb_alloc_o         (wb_alloc),
      .wb_alloc_ready_i   (wb_open),
      .search_poll_addr_o (search_poll_addr),
      .search_hit_i       ('0),
      .search_owner_i     ('0),
      .sig_insert_valid_o (sig_insert_valid),
      .sig_insert_o       (sig_insert),
      .vb_insert_valid_o  (vb_insert_valid),
      .vb_insert_o        (vb_insert),
      .vb_insert_ready_i  (1'b1),
      .vb_read_valid_o    (vb_read_valid),
      .vb_read_addr_o     (vb_read_addr),
      .vb_read_owner_o    (),
      .vb_read_ready_i    (1'b0),
      .vb_read_rsp_valid_i(1'b0),
      .vb_read_rsp_i      ('0),
      .fab_req_valid_o    (req_valid),
      .fab_req_o          (req),
      .fab_req_ready_i    (1'b1),
      .fab_rsp_valid_i    (1'b0),
      .fab_rsp_i          ('0),
      .fab_rdat_valid_i   (rdat_valid),
      .fab_rdat_i         (rdat),
      .fab_fatal_valid_i  (1'b0),
      .fab_fatal_id_i     ('0),
      .fab_id_busy_i      ('0),
      .thread_state_i     ('0),
      .flash_i            ('0),
      .abort_valid_o      (abort_valid),
      .abort_o            (abort_req)
  );

  assign lookup_rsp    = '0;
  assign vb_lookup_rsp = '0;
  assign wake_ready    = 2'b11;

  // ===========================================================================
  // Tag and data arrays
  // ===========================================================================

  function automatic line_addr_t line_in(int unsigned set, int unsigned tag);
    return (line_addr_t'(tag) << SetBits) | line_addr_t'(set);
  endfunction

  // Every way of the held set is held until released. The dirty set gives a
  // dirty victim, which waits for a writeback entry until the buffer opens.
  // Like stv_tag, the answer comes two cycles after the request is taken,
  // and no request is taken in between.
  bit held;
  logic        victim_taken_q;
  logic        victim_answer_q;
  victim_rsp_t victim_next_q;

  assign victim_ready = !victim_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_taken_q   <= 1'b0;
      victim_answer_q  <= 1'b0;
      victim_next_q    <= '0;
      victim_rsp_valid <= 1'b0;
      victim_rsp       <= '0;
    end else begin
      victim_taken_q  <= victim_valid && victim_ready;
      victim_answer_q <= victim_valid && victim_ready && !(held && int'(victim.set) == HeldSet);
      victim_next_q   <= '0;
      if (int'(victim.set) == DirtySet) begin
        victim_next_q.state.valid <= 1'b1;
        victim_next_q.state.dirty <= 1'b1;
        victim_next_q.state.excl  <= 1'b1;
        victim_next_q.addr        <= line_in(DirtySet, 7);
      end
      victim_rsp_valid <= victim_answer_q;
      victim_rsp       <= victim_next_q;
    end
  end

  // Line reads and writes end two cycles after they are taken
  logic [1:0] write_pipe;
  logic [1:0] read_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pipe <= '0;
      read_pipe  <= '0;
    end else begin
      write_pipe <= {write_pipe[0], line_wr_valid};
      read_pipe  <= {read_pipe[0], line_rd_valid};
    end
  end

  assign line_wr_done = write_pipe[1];
  assign line_rd_done = read_pipe[1];

  // ===========================================================================
  // Home node: both beats of an exclusive grant after a fixed latency
  // ===========================================================================

  fab_req_t home_queue[$];
  int       home_due  [$];
  bit       beat_sent;

  always @(posedge clk) begin
    if (rst_n && req_valid && req.op != REQ_COMP_ACK) begin
      home_queue.push_back(req);
      home_due.push_back(cycle + HomeLatency);
    end
    if (rdat_valid && rdat.beat) begin
      void'(home_queue.pop_front());
      void'(home_due.pop_front());
    end
  end

  always_comb begin
    rdat_valid = 1'b0;
    rdat       = '0;
    if (home_queue.size() > 0 && home_due[0] <= cycle) begin
      rdat_valid     = 1'b1;
      rdat.id        = home_queue[0].id;
      rdat.gen       = home_queue[0].gen;
      rdat.exclusive = 1'b1;
      rdat.beat      = beat_sent;
    end
  end

  // Beat 0 goes in the first cycle, beat 1 in the next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sent <= 1'b0;
    end else if (rdat_valid) begin
      beat_sent <= !rdat.beat;
    end
  end

  // ===========================================================================
  // Loads and their wakes
  // ===========================================================================

  localparam int unsigned Loads = 6;

  line_addr_t line_of_load[Loads];
  int         fill_cycle  [Loads];
  int         wake_cycle  [Loads];
  int         wakes       [Loads];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned port = 0; port < 2; port++) begin
        if (wake_valid[port] && wake_ready[port]) begin
          int id;
          id = int'(wake[port].id);
          if (id >= Loads || wake[port].addr[PaddrBits-1:OffsetBits] != line_of_load[id]) begin
            fail($sformatf("wake of load %0d at %h", id, wake[port].addr));
          end else begin
            wakes[id]++;
            wake_cycle[id] = cycle;
          end
        end
      end
      if (rdat_valid && rdat.beat) begin
        for (int unsigned id = 0; id < Loads; id++) begin
          if (home_queue[0].addr == line_of_load[id]) begin
            fill_cycle[id] = cycle;
          end
        end
      end
    end
  end

  task automatic send_load(int unsigned id);
    miss_valid    <= 3'b001;
    miss[0]       <= '0;
    miss[0].port  <= PORT_LD0;
    miss[0].id    <= load_id_t'(id);
    miss[0].addr  <= {line_of_load[id], OffsetBits'(0)};
    miss[0].size  <= SIZE_8;
    @(posedge clk);
    miss_valid <= '0;
    @(negedge clk);
    if (!miss_accept[0]) fail($sformatf("load %0d not accepted", id));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always @(posedge clk) cycle++;

  initial begin
    cycle      = 0;
    errors     = 0;
    held       = 1'b1;
    miss_valid = '0;
    miss       = '0;
    for (int unsigned id = 0; id < Loads; id++) begin
      fill_cycle[id] = -1;
      wake_cycle[id] = -1;
      wakes[id]      = 0;
    end
    line_of_load[0] = line_in(HeldSet, 1);
    line_of_load[1] = line_in(HeldSet, 2);
    line_of_load[2] = line_in(FreeSet, 3);
    line_of_load[3] = line_in(DirtySet, 1);
    line_of_load[4] = line_in(DirtySet, 2);
    line_of_load[5] = line_in(SecondFreeSet, 3);
    wb_open         = 1'b0;

    // A fall of rst_n before the first edge resets the flops
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Two fills of the held set take both install entries
    send_load(0);
    repeat (SecondMissGap) @(posedge clk);
    send_load(1);
    repeat (40) @(posedge clk);
    send_load(2);

    // The fill of the free set is installed while the held set waits
    while (wake_cycle[2] < 0 && cycle < MaxCycles) @(posedge clk);
    if (wake_cycle[2] < 0) begin
      fail("load of the free set never woken");
    end else if (wake_cycle[2] - fill_cycle[2] > FreeInstallBound) begin
      fail($sformatf("load of the free set woken %0d cycles after its fill, bound %0d",
                     wake_cycle[2] - fill_cycle[2], FreeInstallBound));
    end
    if (wakes[0] != 0 || wakes[1] != 0) fail("load of the held set woken while every way is held");

    // Released, the held set takes both fills
    held <= 1'b0;
    repeat (ReleaseBound) @(posedge clk);
    for (int unsigned id = 0; id < 3; id++) begin
      if (wakes[id] != 1) fail($sformatf("load %0d woken %0d times", id, wakes[id]));
    end

    // One install waits for a writeback entry and the second one of its set
    // waits behind it, then a fill of another set comes
    send_load(3);
    repeat (SecondMissGap) @(posedge clk);
    send_load(4);
    repeat (40) @(posedge clk);
    send_load(5);
    while (wake_cycle[5] < 0 && cycle < 2 * MaxCycles) @(posedge clk);
    if (wake_cycle[5] < 0) begin
      fail("load of the second free set never woken");
    end else if (wake_cycle[5] - fill_cycle[5] > FreeInstallBound) begin
      fail($sformatf("load of the second free set woken %0d cycles after its fill, bound %0d",
                     wake_cycle[5] - fill_cycle[5], FreeInstallBound));
    end
    if (wakes[3] != 0 || wakes[4] != 0) fail("load of the dirty set woken without a writeback entry");

    wb_open <= 1'b1;
    repeat (ReleaseBound) @(posedge clk);
    for (int unsigned id = 0; id < Loads; id++) begin
      if (wakes[id] != 1) fail($sformatf("load %0d woken %0d times", id, wakes[id]));
    end

    if (errors == 0) begin
      $display("PASS tb_mshr_held: free-set fills woken %0d and %0d cycles after their fills",
               wake_cycle[2] - fill_cycle[2], wake_cycle[5] - fill_cycle[5]);
    end else begin
      $display("FAIL tb_mshr_held: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(MaxCycles * 10 * 4);
    $display("FAIL tb_mshr_held: watchdog");
    $finish;
  end

endmodule
