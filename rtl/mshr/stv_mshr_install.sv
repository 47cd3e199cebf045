// =============================================================================
// stv_mshr_install.sv : Install buffer, victim eviction and line install
// =============================================================================

module stv_mshr_install
  import stv_pkg::*;
  import stv_mshr_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg,
    localparam int unsigned Installs = Cfg.InstallEntries,
    localparam int unsigned Targets = Cfg.MshrTargets,
    localparam int unsigned InstallIndexBits = (Installs > 1) ? $clog2(Installs) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries seen by misses
    output logic       [Installs-1:0]                       inst_valid_o,
    output logic       [Installs-1:0]                       inst_open_o,
    output line_addr_t [Installs-1:0]                       inst_addr_o,
    output logic       [Installs-1:0][         Targets-1:0] inst_target_valid_o,
    input  logic       [         2:0]                       inst_join_i,
    input  logic       [         2:0][InstallIndexBits-1:0] inst_join_index_i,
    input  target_t    [         2:0]                       join_target_i,
    input  logic       [         2:0]                       join_store_i,

    // Hand-over from the MSHRs
    output logic                     move_ready_o,
    output slot_t                    move_spare_slot_o,
    input  logic                     move_valid_i,
    input  install_t                 move_i,
    input  logic       [Targets-1:0] move_target_valid_i,
    input  target_t    [Targets-1:0] move_target_i,
    output logic                     keep_done_o,
    output fab_id_t                  keep_done_id_o,
    output way_t                     keep_done_way_o,
    output logic                     evict_o,
    output line_addr_t               evict_addr_o,

    // Interlocks
    output logic                       vb_busy_o,
    output line_lock_t                 vb_lock_o,
    output line_lock_t                 victim_lock_o,
    input  line_lock_t                 copy_lock_i,
    input  line_lock_t                 copy_wait_i,
    input  set_lock_t  [LockSlots-1:0] snp_set_lock_i,

    // Fill buffer
    output logic       ram_rd_o,
    output slot_t      ram_rd_slot_o,
    input  line_data_t ram_rd_data_i,
    input  line_mask_t slot_poison_i,

    // Victim choice and line state
    output logic                           victim_valid_o,
    output victim_req_t                    victim_o,
    input  logic                           victim_ready_i,
    input  logic                           victim_rsp_valid_i,
    input  victim_rsp_t                    victim_rsp_i,
    input  logic                           flush_valid_i,
    input  set_t                           flush_set_i,
    input  way_t                           flush_way_i,
    input  logic         [UpdatePorts-1:0] update_all_valid_i,
    input  line_update_t [UpdatePorts-1:0] update_all_i,
    output logic                           update_valid_o,
    output line_update_t                   update_o,

    // Data array
    output logic            line_rd_valid_o,
    output line_read_req_t  line_rd_o,
    input  logic            line_rd_ready_i,
    input  logic            line_rd_rsp_valid_i,
    // The corrected mask is for the data unit's own counters
    // verilator lint_off UNUSEDSIGNAL
    input  line_read_rsp_t  line_rd_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic            line_wr_valid_o,
    output line_write_req_t line_wr_o,
    input  logic            line_wr_ready_i,
    input  logic            line_wr_done_i,

    // Writeback buffer, signatures and victim buffer
    output logic        wb_alloc_valid_o,
    output wb_alloc_t   wb_alloc_o,
    input  logic        wb_alloc_ready_i,
    output logic        sig_insert_valid_o,
    output sig_insert_t sig_insert_o,
    output logic        vb_insert_valid_o,
    output vb_insert_t  vb_insert_o,
    input  logic        vb_insert_ready_i,

    // Completion acknowledgements and wakes
    output logic             ack_valid_o,
    output fab_req_t         ack_o,
    input  logic             ack_ready_i,
    output logic       [1:0] wake_valid_o,
    output load_wake_t [1:0] wake_o,
    input  logic       [1:0] wake_ready_i,
    output logic             store_wake_o,

    // Transactional state
    input  thread_state_t [Threads-1:0] thread_state_i,
    input  flash_t                      flash_i,
    output logic                        abort_valid_o,
    output abort_req_t                  abort_o,

    // RAS
    output logic       err_valid_o,
    output err_event_t err_o
);

  localparam int unsigned SetBits = set_bits(Cfg);
  // Lookups that missed the lock update the line at the latest at the edge
  // after the lock appears
  localparam int unsigned SettleCycles = 2;

  typedef logic [InstallIndexBits-1:0] entry_t;
  typedef logic [$clog2(Targets)-1:0] target_index_t;

  typedef enum logic [3:0] {
    I_IDLE       = 4'd0,
    I_VREQ       = 4'd2,
    I_VRSP       = 4'd3,
    I_SETTLE     = 4'd4,
    I_READ       = 4'd5,
    I_READ_WAIT  = 4'd6,
    I_WB_ALLOC   = 4'd7,
    I_WRITE      = 4'd8,
    I_WRITE_WAIT = 4'd9,
    I_COMMIT     = 4'd10,
    I_SET_WRITE  = 4'd11,
    I_UPGRADE    = 4'd12,
    I_DECIDE     = 4'd13
  } install_state_e;

  // verilator lint_off UNUSEDSIGNAL
  function automatic set_t set_of(line_addr_t addr);
    return set_t'(addr[SetBits-1:0]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic set_locked(set_t set, set_lock_t [LockSlots-1:0] locks);
    logic hit;
    hit = 1'b0;
    for (int unsigned slot = 0; slot < LockSlots; slot++) begin
      hit |= locks[slot].valid && locks[slot].set == set;
    end
    return hit;
  endfunction

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic     [Installs-1:0]               valid_q;
  install_t [Installs-1:0]               rec_q;
  logic     [Installs-1:0][ Targets-1:0] target_valid_q;
  target_t  [Installs-1:0][ Targets-1:0] target_q;
  logic     [Installs-1:0]               installed_q;
  logic     [Installs-1:0]               store_pend_q;
  logic     [Installs-1:0]               ack_pend_q;
  logic     [Installs-1:0][ Threads-1:0] abort_pend_q;
  slot_t    [Installs-1:0]               spare_slot_q;
  logic     [Installs-1:0][Installs-1:0] older_q;
  logic     [Installs-1:0]               rolled_q;

  assign inst_valid_o        = valid_q;
  assign inst_open_o         = valid_q & ~installed_q;
  assign inst_target_valid_o = target_valid_q;

  always_comb begin
    for (int unsigned e = 0; e < Installs; e++) begin
      inst_addr_o[e] = rec_q[e].addr;
    end
  end

  // Oldest entry of a candidate set
  function automatic logic [Installs-1:0] oldest(logic [Installs-1:0] candidates,
                                                 logic [Installs-1:0][Installs-1:0] older);
    logic [Installs-1:0] pick;
    for (int unsigned e = 0; e < Installs; e++) begin
      pick[e] = candidates[e];
      for (int unsigned other = 0; other < Installs; other++) begin
        if (candidates[other] && older[other][e]) begin
          pick[e] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  function automatic entry_t first_of(logic [Installs-1:0] mask);
    entry_t index;
    index = '0;
    for (int e = Installs - 1; e >= 0; e--) begin
      if (mask[e]) begin
        index = entry_t'(e);
      end
    end
    return index;
  endfunction

  logic   free_any;
  entry_t free_index;

  assign free_any          = !(&valid_q);
  assign free_index        = first_of(~valid_q);
  assign move_ready_o      = free_any;
  assign move_spare_slot_o = spare_slot_q[free_index];

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  install_state_e                state_q;
  entry_t                        cur_q;
  logic           [         1:0] settle_q;
  victim_rsp_t                   victim_q;
  logic                          lock_valid_q;
  line_addr_t                    lock_addr_q;
  logic                          wb_done_q;
  logic                          written_q;
  wb_kind_e                      wb_kind_q;
  logic                          wb_poison_all_q;
  line_data_t                    hold_data_q;
  line_mask_t                    hold_poison_q;
  logic                          flush_q;
  set_t                          flush_set_q;
  way_t                          flush_way_q;

  // Not every field of the current record is read
  // verilator lint_off UNUSEDSIGNAL
  install_t                      cur;
  // verilator lint_on UNUSEDSIGNAL
  set_t                          cur_set;
  logic           [Installs-1:0] pending;
  logic                          start;
  logic                          flush_start;
  entry_t                        start_index;

  // A flush works on the set of its request and has no install entry
  assign cur     = rec_q[cur_q];
  assign cur_set = flush_q ? flush_set_q : set_of(cur.addr);

  always_comb begin
    for (int unsigned e = 0; e < Installs; e++) begin
      pending[e] = valid_q[e] && !installed_q[e];
    end
  end

  // A flush goes ahead of installs. It ends with the line invalid, so the
  // installs wait for at most one flush per marked line.
  assign flush_start         = state_q == I_IDLE && flush_valid_i;
  assign start               = state_q == I_IDLE && |pending && !flush_valid_i;
  assign start_index         = first_of(oldest(pending, older_q));

  assign victim_lock_o.valid = lock_valid_q;
  assign victim_lock_o.addr  = lock_addr_q;

  // Fill buffer read, held until the line write is taken
  assign ram_rd_o            = start && rec_q[start_index].kind != INSTALL_UPGRADE;
  assign ram_rd_slot_o       = start ? rec_q[start_index].slot : cur.slot;

  // Victim request
  assign victim_valid_o      = state_q == I_VREQ && !set_locked(cur_set, snp_set_lock_i);
  assign victim_o.set        = cur_set;
  assign victim_o.way        = flush_way_q;
  assign victim_o.forced     = flush_q;

  // ===========================================================================
  // Victim state, followed from its answer until the install
  // ===========================================================================

  // The victim answer shows the line as it was before the answer cycle. Every
  // later change of the way (lookups in flight, snoop actions, flashes) is
  // applied here, so the eviction always acts on the line as it is.
  line_state_t victim_next;

  always_comb begin
    victim_next = (state_q == I_VRSP) ? victim_rsp_i.state : victim_q.state;
    for (int unsigned port = 0; port < UpdatePorts; port++) begin
      if (update_all_valid_i[port] && update_all_i[port].set == cur_set &&
          update_all_i[port].way == ((state_q == I_VRSP) ? victim_rsp_i.way : victim_q.way)) begin
        unique case (update_all_i[port].kind)
          UPD_SET_READ: victim_next.rd = victim_next.rd | update_all_i[port].rd;
          UPD_SET_WRITE: begin
            victim_next.dirty = 1'b1;
            victim_next.wr    = victim_next.wr | update_all_i[port].wr;
          end
          UPD_CLEAN: victim_next.dirty = 1'b0;
          UPD_DOWNGRADE: begin
            victim_next.excl  = 1'b0;
            victim_next.dirty = 1'b0;
          end
          UPD_INVALIDATE: begin
            victim_next.valid = 1'b0;
            victim_next.rd    = '0;
            victim_next.wr    = '0;
          end
          default: ;
        endcase
      end
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      if (flash_i.rollback[t] && victim_next.wr[t]) begin
        victim_next.valid = 1'b0;
      end
      if (flash_i.rollback[t] || flash_i.commit[t]) begin
        victim_next.rd[t] = 1'b0;
        victim_next.wr[t] = 1'b0;
      end
    end
  end

  // Victim facts
  logic                  victim_valid;
  logic    [Threads-1:0] victim_writers;
  thread_t               victim_owner;
  logic                  victim_bad_tag;
  logic    [Threads-1:0] readers_left;

  assign victim_valid = victim_q.state.valid;
  assign victim_writers = victim_q.state.wr;
  assign victim_owner = victim_writers[1];
  assign victim_bad_tag = victim_q.tag_error &&
                          (victim_q.state.dirty || |victim_writers || victim_q.state.error);
  assign readers_left = victim_q.state.rd & ~(flash_i.commit | flash_i.rollback);

  logic need_vb;
  logic need_late_wb;
  logic commit_ready;
  logic fire;

  // A written victim goes to the victim buffer. When its owner commits first,
  // it is a dirty line and is written back instead.
  // A line with the error mark of a failed flash leaves poisoned as WB_FULL,
  // clean or shared alike, and never to the victim buffer.
  logic victim_marked;
  logic victim_flush;

  assign victim_marked = victim_valid && victim_q.state.error;
  assign victim_flush  = victim_valid && !victim_bad_tag &&
                         ((victim_q.state.dirty && !(|victim_writers)) || victim_marked);
  assign need_vb = victim_valid && |victim_writers && !victim_bad_tag && !victim_marked;
  assign need_late_wb = victim_flush && !wb_done_q;
  // The install skips cycles with a commit or abort flash, so that the line
  // leaves in the state the flash gives it
  assign commit_ready = state_q == I_COMMIT && !set_locked(
      cur_set, snp_set_lock_i
  ) && !need_late_wb && flash_i.commit == '0 && flash_i.rollback == '0;

  // The victim buffer entry is set at the edge that clears the L1 line
  assign vb_insert_valid_o = commit_ready && need_vb;
  assign fire = commit_ready && (!need_vb || (vb_insert_valid_o && vb_insert_ready_i));

  always_comb begin
    vb_insert_o        = '0;
    vb_insert_o.owner  = victim_owner;
    vb_insert_o.addr   = victim_q.addr;
    vb_insert_o.data   = hold_data_q;
    vb_insert_o.poison = hold_poison_q;
  end

  // Signature insert of the read set that leaves
  assign sig_insert_valid_o  = fire && victim_valid && |readers_left;
  assign sig_insert_o.thread = readers_left;
  assign sig_insert_o.addr   = victim_q.addr;

  assign evict_o             = fire && victim_valid;
  assign evict_addr_o        = victim_q.addr;

  // Line read of a dirty or written victim
  assign line_rd_valid_o     = state_q == I_READ;
  always_comb begin
    line_rd_o      = '0;
    line_rd_o.kind = LINE_RD_EVICT;
    line_rd_o.set  = cur_set;
    line_rd_o.way  = victim_q.way;
    line_rd_o.addr = victim_q.addr;
  end

  logic ecc_abort;

  assign ecc_abort = state_q == I_READ_WAIT && line_rd_rsp_valid_i && victim_valid &&
                     !victim_marked && |victim_writers && |line_rd_rsp_i.poison;

  // Writeback of a dirty victim
  assign wb_alloc_valid_o = state_q == I_WB_ALLOC;
  always_comb begin
    wb_alloc_o        = '0;
    wb_alloc_o.kind   = wb_kind_q;
    wb_alloc_o.addr   = victim_q.addr;
    wb_alloc_o.data   = hold_data_q;
    wb_alloc_o.poison = wb_poison_all_q ? '1 : hold_poison_q;
  end

  // Line write
  assign line_wr_valid_o = state_q == I_WRITE;
  always_comb begin
    line_wr_o        = '0;
    line_wr_o.set    = cur_set;
    line_wr_o.way    = victim_q.way;
    line_wr_o.addr   = cur.addr;
    line_wr_o.data   = ram_rd_data_i;
    line_wr_o.poison = slot_poison_i;
  end

  // R bits for current, undoomed transactions of the targets
  logic [Threads-1:0] install_readers;
  logic               owner_write;

  always_comb begin
    install_readers = '0;
    for (int unsigned t = 0; t < Targets; t++) begin
      thread_t thread;
      thread = target_q[cur_q][t].thread;
      if (target_valid_q[cur_q][t] && target_q[cur_q][t].tracked &&
          target_q[cur_q][t].seq == thread_state_i[thread].seq &&
          thread_state_i[thread].active && !thread_state_i[thread].doomed &&
          !flash_i.commit[thread] && !flash_i.rollback[thread]) begin
        install_readers[thread] = 1'b1;
      end
    end
  end

  assign owner_write = cur.owner_write && !flash_i.commit[cur.owner] &&
                       !flash_i.rollback[cur.owner];

  // Line state updates
  logic upgrade_fire;
  logic set_write_fire;

  assign upgrade_fire   = state_q == I_UPGRADE && settle_q == '0;
  assign set_write_fire = state_q == I_SET_WRITE;

  always_comb begin
    update_valid_o  = 1'b0;
    update_o        = '0;
    update_o.set    = cur_set;
    update_o.way    = victim_q.way;
    update_o.addr   = cur.addr;
    update_o.thread = cur.owner;
    if (fire && flush_q) begin
      update_valid_o = 1'b1;
      update_o.kind  = UPD_INVALIDATE;
      update_o.addr  = victim_q.addr;
    end else if (fire) begin
      update_valid_o = 1'b1;
      update_o.kind  = UPD_INSTALL;
      update_o.excl  = cur.excl || cur.kind == INSTALL_VB;
      update_o.rd    = cur.kind == INSTALL_VB ? '0 : install_readers;
      update_o.wr    = (cur.kind == INSTALL_VB && owner_write) ?
                       (Threads'(1) << cur.owner) : '0;
    end else if (set_write_fire) begin
      // A swap-back whose owner aborted meanwhile holds speculative data. It
      // stays locked from its install until this invalidate.
      update_valid_o = 1'b1;
      update_o.kind  = (rolled_q[cur_q] || flash_i.rollback[cur.owner]) ? UPD_INVALIDATE :
                                                                          UPD_SET_WRITE;
      update_o.wr = owner_write ? (Threads'(1) << cur.owner) : '0;
    end else if (upgrade_fire) begin
      update_valid_o = !cur.lost;
      update_o.kind  = UPD_UPGRADE;
      update_o.way   = cur.way;
      update_o.excl  = 1'b1;
    end
  end

  // ===========================================================================
  // Sequencer state
  // ===========================================================================

  logic install_done;
  logic copy_conflict;
  logic fresh_victim;

  assign install_done = (fire && !flush_q && cur.kind != INSTALL_VB) || set_write_fire ||
                        upgrade_fire;
  // A line with a clean copy under way or asked for is not evicted meanwhile
  assign copy_conflict = victim_rsp_i.state.valid &&
                         ((copy_lock_i.valid && copy_lock_i.addr == victim_rsp_i.addr) ||
                          (copy_wait_i.valid && copy_wait_i.addr == victim_rsp_i.addr));

  // A line installed by an entry that still wakes its loads is kept, so that
  // the loads find it.
  always_comb begin
    fresh_victim = 1'b0;
    for (int unsigned e = 0; e < Installs; e++) begin
      if (valid_q[e] && installed_q[e] && rec_q[e].addr == victim_rsp_i.addr &&
          victim_rsp_i.state.valid) begin
        fresh_victim = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= I_IDLE;
      cur_q           <= '0;
      settle_q        <= '0;
      victim_q        <= '0;
      lock_valid_q    <= 1'b0;
      lock_addr_q     <= '0;
      wb_done_q       <= 1'b0;
      written_q       <= 1'b0;
      wb_kind_q       <= WB_KIND_FULL;
      wb_poison_all_q <= 1'b0;
      flush_q         <= 1'b0;
      flush_set_q     <= '0;
      flush_way_q     <= '0;
    end else begin
      victim_q.state <= victim_next;

      unique case (state_q)
        I_IDLE: begin
          if (flush_start) begin
            flush_q     <= 1'b1;
            flush_set_q <= flush_set_i;
            flush_way_q <= flush_way_i;
            wb_done_q   <= 1'b0;
            written_q   <= 1'b0;
            state_q     <= I_VREQ;
          end else if (start) begin
            cur_q     <= start_index;
            wb_done_q <= 1'b0;
            written_q <= 1'b0;
            if (rec_q[start_index].kind == INSTALL_UPGRADE) begin
              state_q      <= I_UPGRADE;
              settle_q     <= 2'(SettleCycles);
              lock_valid_q <= !rec_q[start_index].lost;
              lock_addr_q  <= rec_q[start_index].addr;
            end else begin
              state_q <= I_VREQ;
            end
          end
        end

        I_VREQ: begin
          if (victim_valid_o && victim_ready_i) begin
            state_q <= I_VRSP;
          end
        end

        I_VRSP: begin
          victim_q.way       <= victim_rsp_i.way;
          victim_q.addr      <= victim_rsp_i.addr;
          victim_q.tag_error <= victim_rsp_i.tag_error;
          if (!victim_rsp_valid_i || copy_conflict || fresh_victim) begin
            // No way, or the clean copy or a pending wake holds this line
            state_q <= I_VREQ;
          end else if (flush_q && !(victim_rsp_i.state.valid && victim_rsp_i.state.error)) begin
            flush_q <= 1'b0;
            state_q <= I_IDLE;
          end else if (flush_q) begin
            // Loads and stores have not updated a marked line since its mark
            // was set, so the flush needs no settling time
            lock_valid_q <= 1'b1;
            lock_addr_q  <= victim_rsp_i.addr;
            state_q      <= victim_rsp_i.tag_error ? I_DECIDE : I_READ;
          end else if (!victim_rsp_i.state.valid) begin
            state_q <= I_WRITE;
          end else begin
            // Lock the line and let lookups in flight finish
            lock_valid_q <= 1'b1;
            lock_addr_q  <= victim_rsp_i.addr;
            settle_q     <= 2'(SettleCycles);
            state_q      <= I_SETTLE;
          end
        end

        I_SETTLE: begin
          settle_q <= settle_q - 1'b1;
          if (settle_q == 2'd1) begin
            state_q <= I_DECIDE;
          end
        end

        I_DECIDE: begin
          if (victim_valid && !victim_bad_tag &&
              (victim_q.state.dirty || |victim_writers || victim_flush)) begin
            state_q <= I_READ;
          end else begin
            state_q <= flush_q ? I_COMMIT : I_WRITE;
          end
        end

        I_READ: begin
          if (line_rd_ready_i) begin
            state_q <= I_READ_WAIT;
          end
        end

        I_READ_WAIT: begin
          if (line_rd_rsp_valid_i) begin
            wb_kind_q <= (|victim_q.state.rd && !victim_marked) ? WB_KIND_KEEP_SHARED :
                                                                  WB_KIND_FULL;
            wb_poison_all_q <= victim_marked;
            if (ecc_abort) begin
              // The abort invalidates the line, so the victim is chosen again
              lock_valid_q <= 1'b0;
              state_q      <= I_VREQ;
            end else if (victim_flush) begin
              state_q <= I_WB_ALLOC;
            end else begin
              state_q <= flush_q ? I_COMMIT : I_WRITE;
            end
          end
        end

        I_WB_ALLOC: begin
          if (wb_alloc_ready_i) begin
            wb_done_q <= 1'b1;
            state_q   <= (written_q || flush_q) ? I_COMMIT : I_WRITE;
          end
        end

        I_WRITE: begin
          if (line_wr_ready_i) begin
            state_q <= I_WRITE_WAIT;
          end
        end

        I_WRITE_WAIT: begin
          if (line_wr_done_i) begin
            written_q <= 1'b1;
            state_q   <= I_COMMIT;
          end
        end

        I_COMMIT: begin
          if (need_late_wb) begin
            wb_kind_q <= (|victim_q.state.rd && !victim_marked) ? WB_KIND_KEEP_SHARED :
                                                                  WB_KIND_FULL;
            wb_poison_all_q <= victim_marked;
            state_q <= I_WB_ALLOC;
          end else if (fire) begin
            lock_valid_q <= 1'b0;
            flush_q      <= 1'b0;
            state_q      <= (cur.kind == INSTALL_VB && !flush_q) ? I_SET_WRITE : I_IDLE;
          end
        end

        I_SET_WRITE: state_q <= I_IDLE;

        I_UPGRADE: begin
          if (settle_q != '0) begin
            settle_q <= settle_q - 1'b1;
          end else if (install_done) begin
            lock_valid_q <= 1'b0;
            state_q      <= I_IDLE;
          end
        end

        default: state_q <= I_IDLE;
      endcase
    end
  end

  // Read-out of the victim
  always_ff @(posedge clk_i) begin
    if (state_q == I_READ_WAIT && line_rd_rsp_valid_i) begin
      hold_data_q   <= line_rd_rsp_i.data;
      hold_poison_q <= line_rd_rsp_i.poison;
    end
  end

  // ===========================================================================
  // Wakes, completion acknowledgements and store wakes
  // ===========================================================================

  logic          [         1:0] wake_taken;
  entry_t        [         1:0] wake_taken_entry;
  target_index_t [         1:0] wake_taken_target;
  logic          [         1:0] wake_hold;
  entry_t        [         1:0] wake_hold_entry;
  entry_t                       ack_entry;
  logic          [Installs-1:0] store_ready;

  stv_mshr_wake #(
      .Cfg(Cfg)
  ) u_wake (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (valid_q),
      .installed_i        (installed_q),
      .rec_i              (rec_q),
      .target_valid_i     (target_valid_q),
      .target_i           (target_q),
      .older_i            (older_q),
      .ack_pend_i         (ack_pend_q),
      .store_pend_i       (store_pend_q),
      .wake_valid_o       (wake_valid_o),
      .wake_o             (wake_o),
      .wake_ready_i       (wake_ready_i),
      .wake_taken_o       (wake_taken),
      .wake_taken_entry_o (wake_taken_entry),
      .wake_taken_target_o(wake_taken_target),
      .wake_hold_o        (wake_hold),
      .wake_hold_entry_o  (wake_hold_entry),
      .ack_valid_o        (ack_valid_o),
      .ack_o              (ack_o),
      .ack_ready_i        (ack_ready_i),
      .ack_entry_o        (ack_entry),
      .keep_done_o        (keep_done_o),
      .keep_done_id_o     (keep_done_id_o),
      .keep_done_way_o    (keep_done_way_o),
      .store_ready_o      (store_ready),
      .store_wake_o       (store_wake_o)
  );

  // ===========================================================================
  // Aborts and error events
  // ===========================================================================


  // FABRIC aborts of a failed miss, one thread per cycle, after any ECC abort
  logic    [Installs-1:0] abort_candidates;
  entry_t                 abort_entry;
  thread_t                abort_thread;
  logic                   fabric_abort;

  always_comb begin
    for (int unsigned e = 0; e < Installs; e++) begin
      abort_candidates[e] = valid_q[e] && |abort_pend_q[e];
    end
  end

  assign abort_entry  = first_of(abort_candidates);
  assign abort_thread = !abort_pend_q[abort_entry][0];
  assign fabric_abort = |abort_candidates && !ecc_abort;

  always_comb begin
    abort_valid_o      = ecc_abort || fabric_abort;
    abort_o            = '0;
    abort_o.addr_valid = 1'b1;
    if (ecc_abort) begin
      abort_o.thread = victim_owner;
      abort_o.seq    = thread_state_i[victim_owner].seq;
      abort_o.cause  = CAUSE_ECC;
      abort_o.addr   = victim_q.addr;
    end else begin
      abort_o.thread = abort_thread;
      abort_o.seq    = thread_state_i[abort_thread].seq;
      abort_o.cause  = CAUSE_FABRIC;
      abort_o.addr   = rec_q[abort_entry].addr;
    end
  end

  // A dirty or written victim whose tag failed parity leaves without its data
  assign err_valid_o = state_q == I_DECIDE && victim_valid && victim_bad_tag;
  always_comb begin
    err_o            = '0;
    err_o.cls        = ERR_TAG_FATAL;
    err_o.unit       = UNIT_MSHR;
    err_o.addr_valid = 1'b1;
    err_o.addr       = {victim_q.addr, OffsetBits'(0)};
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  logic [Installs-1:0] joined;
  logic [Installs-1:0] done;
  logic [Installs-1:0] vb_pending;

  always_comb begin
    joined = '0;
    for (int unsigned p = 0; p < 3; p++) begin
      if (inst_join_i[p]) begin
        joined[inst_join_index_i[p]] = 1'b1;
      end
    end
    for (int unsigned e = 0; e < Installs; e++) begin
      done[e] = valid_q[e] && installed_q[e] && target_valid_q[e] == '0 && !store_pend_q[e] &&
                !ack_pend_q[e] && abort_pend_q[e] == '0 && !joined[e] &&
                !(wake_hold[0] && wake_hold_entry[0] == entry_t'(e)) &&
                !(wake_hold[1] && wake_hold_entry[1] == entry_t'(e));
    end
  end

  function automatic logic [Threads-1:0] fabric_victims(logic [Targets-1:0] valid,
                                                        target_t [Targets-1:0] targets,
                                                        thread_state_t [Threads-1:0] threads);
    logic [Threads-1:0] hit;
    hit = '0;
    for (int unsigned t = 0; t < Targets; t++) begin
      if (valid[t] && targets[t].tracked && targets[t].seq == threads[targets[t].thread].seq &&
          threads[targets[t].thread].active && !threads[targets[t].thread].doomed) begin
        hit[targets[t].thread] = 1'b1;
      end
    end
    return hit;
  endfunction

  // Targets and store flags with this cycle's rollbacks, joins and wakes
  logic    [Installs-1:0][Targets-1:0] target_valid_d;
  target_t [Installs-1:0][Targets-1:0] target_d;
  logic    [Installs-1:0]              store_pend_d;

  logic                                placed;

  always_comb begin
    target_valid_d = target_valid_q;
    target_d       = target_q;
    store_pend_d   = store_pend_q;
    placed         = 1'b0;

    for (int unsigned e = 0; e < Installs; e++) begin
      for (int unsigned t = 0; t < Targets; t++) begin
        if (flash_i.rollback[target_q[e][t].thread]) begin
          target_d[e][t].tracked = 1'b0;
        end
      end
    end

    for (int unsigned port = 0; port < 2; port++) begin
      if (wake_taken[port]) begin
        target_valid_d[wake_taken_entry[port]][wake_taken_target[port]] = 1'b0;
      end
    end

    if (store_wake_o) begin
      store_pend_d = store_pend_q & ~store_ready;
    end

    // A joined target takes a slot that was free at the start of the cycle
    for (int unsigned p = 0; p < 3; p++) begin
      if (inst_join_i[p]) begin
        if (join_store_i[p]) begin
          store_pend_d[inst_join_index_i[p]] = 1'b1;
        end else begin
          placed = 1'b0;
          for (int unsigned t = 0; t < Targets; t++) begin
            if (!placed && !target_valid_q[inst_join_index_i[p]][t] &&
                !target_valid_d[inst_join_index_i[p]][t]) begin
              placed                                  = 1'b1;
              target_valid_d[inst_join_index_i[p]][t] = 1'b1;
              target_d[inst_join_index_i[p]][t]       = join_target_i[p];
              if (flash_i.rollback[join_target_i[p].thread]) begin
                target_d[inst_join_index_i[p]][t].tracked = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < Installs; e++) begin
      vb_pending[e] = valid_q[e] && !installed_q[e] && rec_q[e].kind == INSTALL_VB;
    end
  end

  assign vb_busy_o       = |vb_pending;
  assign vb_lock_o.valid = vb_busy_o;
  assign vb_lock_o.addr  = rec_q[first_of(vb_pending)].addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      rec_q          <= '0;
      target_valid_q <= '0;
      target_q       <= '0;
      installed_q    <= '0;
      store_pend_q   <= '0;
      ack_pend_q     <= '0;
      abort_pend_q   <= '0;
      older_q        <= '0;
      rolled_q       <= '0;
      for (int unsigned e = 0; e < Installs; e++) begin
        spare_slot_q[e] <= slot_t'(Cfg.Mshrs + e);
      end
    end else begin
      target_valid_q <= target_valid_d;
      target_q       <= target_d;
      store_pend_q   <= store_pend_d;

      for (int unsigned e = 0; e < Installs; e++) begin
        if (flash_i.commit[rec_q[e].owner] || flash_i.rollback[rec_q[e].owner]) begin
          rec_q[e].owner_write <= 1'b0;
        end
        if (flash_i.rollback[rec_q[e].owner] && rec_q[e].kind == INSTALL_VB &&
            rec_q[e].owner_write) begin
          rolled_q[e] <= 1'b1;
        end
      end

      if (ack_valid_o && ack_ready_i) begin
        ack_pend_q[ack_entry] <= 1'b0;
      end

      if (fabric_abort) begin
        abort_pend_q[abort_entry][abort_thread] <= 1'b0;
      end

      // Install done
      if (install_done) begin
        installed_q[cur_q] <= 1'b1;
        rec_q[cur_q].way   <= (cur.kind == INSTALL_UPGRADE) ? cur.way : victim_q.way;
      end

      // Upgrades whose line this install evicts
      for (int unsigned e = 0; e < Installs; e++) begin
        if (evict_o && valid_q[e] && rec_q[e].kind == INSTALL_UPGRADE &&
            rec_q[e].addr == victim_q.addr && !installed_q[e]) begin
          rec_q[e].lost <= 1'b1;
        end
      end

      // Free
      for (int unsigned e = 0; e < Installs; e++) begin
        if (done[e]) begin
          valid_q[e]      <= 1'b0;
          spare_slot_q[e] <= rec_q[e].slot;
          for (int unsigned other = 0; other < Installs; other++) begin
            older_q[other][e] <= 1'b0;
            older_q[e][other] <= 1'b0;
          end
        end
      end

      // New entry
      if (move_valid_i) begin
        valid_q[free_index] <= 1'b1;
        rec_q[free_index] <= move_i;
        target_valid_q[free_index] <= move_target_valid_i;
        target_q[free_index] <= move_target_i;
        installed_q[free_index]    <= move_i.kind == INSTALL_DROP ||
                                      (move_i.kind == INSTALL_UPGRADE && move_i.lost);
        store_pend_q[free_index] <= move_i.store;
        rolled_q[free_index]       <= move_i.kind == INSTALL_VB && move_i.owner_write &&
                                      flash_i.rollback[move_i.owner];
        ack_pend_q[free_index] <= move_i.kind inside {INSTALL_FILL, INSTALL_UPGRADE};
        abort_pend_q[free_index] <= (move_i.kind == INSTALL_DROP && move_i.error) ? fabric_victims(
            move_target_valid_i, move_target_i, thread_state_i
        ) : '0;
        for (int unsigned other = 0; other < Installs; other++) begin
          older_q[other][free_index] <= valid_q[other] && !done[other];
          older_q[free_index][other] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_move_into_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_valid_i |-> move_ready_o);

  a_join_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_join_i[0] |-> valid_q[inst_join_index_i[0]]);

  a_victim_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_valid_o && !victim_ready_i |=> state_q == I_VREQ);

  a_line_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_wr_valid_o && !line_wr_ready_i |=> line_wr_valid_o && $stable(
      line_wr_o
  ));

  a_line_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_rd_valid_o && !line_rd_ready_i |=> line_rd_valid_o && $stable(
      line_rd_o
  ));

  a_wb_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid_o && !wb_alloc_ready_i |=> wb_alloc_valid_o && $stable(
      wb_alloc_o
  ));

  a_install_under_set_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && update_o.kind == UPD_INSTALL |-> !set_locked(
      cur_set, snp_set_lock_i
  ));

  a_vb_insert_with_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_insert_valid_o && vb_insert_ready_i |-> update_valid_o && update_o.kind == UPD_INSTALL);

  // Error-marked lines
  a_marked_written_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && victim_marked && !victim_bad_tag |-> wb_done_q);

  a_marked_wb_poisoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid_o && (flush_q || victim_marked) |->
      wb_alloc_o.kind == WB_KIND_FULL && wb_alloc_o.poison == '1);

  a_marked_not_in_vb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vb_insert_valid_o |-> !victim_marked);

  a_flush_invalidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && flush_q |-> update_o.kind == UPD_INVALIDATE);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
