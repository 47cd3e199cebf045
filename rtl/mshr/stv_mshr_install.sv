// =============================================================================
// stv_mshr_install.sv : Install buffer entries, wakes and aborts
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

    // Fills given back to their MSHRs
    input  logic                    move_wait_i,
    output logic                    back_valid_o,
    output install_t                back_o,
    output logic     [ Targets-1:0] back_target_valid_o,
    output target_t  [ Targets-1:0] back_target_o,
    output logic                    back_store_o,
    output logic     [Installs-1:0] release_o,
    output fab_id_t  [Installs-1:0] release_id_o,

    // Interlocks
    output logic                           vb_busy_o,
    output line_lock_t                     vb_lock_o,
    output line_lock_t [     Installs-1:0] victim_lock_o,
    input  line_lock_t                     copy_lock_i,
    input  way_t                           copy_lock_way_i,
    input  line_lock_t                     copy_wait_i,
    input  way_t                           copy_wait_way_i,
    input  copy_keep_t [CopyKeepSlots-1:0] copy_keep_i,
    input  set_lock_t  [    LockSlots-1:0] snp_set_lock_i,

    // Fill buffer
    output logic       ram_rd_o,
    output slot_t      ram_rd_slot_o,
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
    output logic             line_rd_valid_o,
    output line_read_req_t   line_rd_o,
    input  logic             line_rd_ready_i,
    input  logic             line_rd_rsp_valid_i,
    // The corrected mask is for the data unit's own counters
    // verilator lint_off UNUSEDSIGNAL
    input  line_read_rsp_t   line_rd_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic             line_wr_valid_o,
    output line_write_head_t line_wr_o,
    input  logic             line_wr_ready_i,
    input  logic             line_wr_done_i,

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
    output line_addr_t       store_line_o,

    // Transactional state
    input  thread_state_t [Threads-1:0] thread_state_i,
    input  flash_t                      flash_i,
    output logic                        abort_valid_o,
    output abort_req_t                  abort_o
);

  typedef logic [InstallIndexBits-1:0] entry_t;
  typedef logic [$clog2(Targets)-1:0] target_index_t;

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
  logic     [Installs-1:0]               pinned_q;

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
  // Install contexts
  // ===========================================================================

  logic            [Installs-1:0]              install_done;
  way_t            [Installs-1:0]              install_way;
  logic            [Installs-1:0]              yield_ok;
  logic            [Installs-1:0]              yield;
  entry_t                                      yield_entry;
  logic            [Installs-1:0]              way_found;
  logic                                        ecc_abort;
  thread_t                                     ecc_abort_thread;
  line_addr_t                                  ecc_abort_addr;

  // Targets and store flags with this cycle's rollbacks, joins and wakes. An
  // install chosen in this cycle sets R for the targets that join in it,
  // because its update leaves in the next cycle.
  logic            [Installs-1:0][Targets-1:0] target_valid_d;
  target_t         [Installs-1:0][Targets-1:0] target_d;

  // The data field of the sequencer's line write is left empty
  // verilator lint_off UNUSEDSIGNAL
  line_write_req_t                             line_write;
  // verilator lint_on UNUSEDSIGNAL

  assign line_wr_o.set    = line_write.set;
  assign line_wr_o.way    = line_write.way;
  assign line_wr_o.addr   = line_write.addr;
  assign line_wr_o.poison = line_write.poison;

  stv_mshr_install_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (valid_q),
      .installed_i        (installed_q),
      .rec_i              (rec_q),
      .target_valid_i     (target_valid_d),
      .target_i           (target_d),
      .older_i            (older_q),
      .rolled_i           (rolled_q),
      .move_valid_i       (move_valid_i),
      .move_entry_i       (free_index),
      .move_kind_i        (move_i.kind),
      .move_addr_i        (move_i.addr),
      .install_done_o     (install_done),
      .install_way_o      (install_way),
      .yield_i            (yield_ok),
      .yield_o            (yield),
      .yield_entry_o      (yield_entry),
      .way_found_o        (way_found),
      .evict_o            (evict_o),
      .evict_addr_o       (evict_addr_o),
      .victim_lock_o      (victim_lock_o),
      .copy_lock_i        (copy_lock_i),
      .copy_lock_way_i    (copy_lock_way_i),
      .copy_wait_i        (copy_wait_i),
      .copy_wait_way_i    (copy_wait_way_i),
      .copy_keep_i        (copy_keep_i),
      .snp_set_lock_i     (snp_set_lock_i),
      .ram_rd_o           (ram_rd_o),
      .ram_rd_slot_o      (ram_rd_slot_o),
      .slot_poison_i      (slot_poison_i),
      .victim_valid_o     (victim_valid_o),
      .victim_o           (victim_o),
      .victim_ready_i     (victim_ready_i),
      .victim_rsp_valid_i (victim_rsp_valid_i),
      .victim_rsp_i       (victim_rsp_i),
      .flush_valid_i      (flush_valid_i),
      .flush_set_i        (flush_set_i),
      .flush_way_i        (flush_way_i),
      .update_all_valid_i (update_all_valid_i),
      .update_all_i       (update_all_i),
      .update_valid_o     (update_valid_o),
      .update_o           (update_o),
      .line_rd_valid_o    (line_rd_valid_o),
      .line_rd_o          (line_rd_o),
      .line_rd_ready_i    (line_rd_ready_i),
      .line_rd_rsp_valid_i(line_rd_rsp_valid_i),
      .line_rd_rsp_i      (line_rd_rsp_i),
      .line_wr_valid_o    (line_wr_valid_o),
      .line_wr_o          (line_write),
      .line_wr_ready_i    (line_wr_ready_i),
      .line_wr_done_i     (line_wr_done_i),
      .wb_alloc_valid_o   (wb_alloc_valid_o),
      .wb_alloc_o         (wb_alloc_o),
      .wb_alloc_ready_i   (wb_alloc_ready_i),
      .sig_insert_valid_o (sig_insert_valid_o),
      .sig_insert_o       (sig_insert_o),
      .vb_insert_valid_o  (vb_insert_valid_o),
      .vb_insert_o        (vb_insert_o),
      .vb_insert_ready_i  (vb_insert_ready_i),
      .thread_state_i     (thread_state_i),
      .flash_i            (flash_i),
      .ecc_abort_o        (ecc_abort),
      .ecc_abort_thread_o (ecc_abort_thread),
      .ecc_abort_addr_o   (ecc_abort_addr)
  );

  // ===========================================================================
  // Give-back and release of fills
  // ===========================================================================

  // A fill keeps its MSHR until its install has a way. While it has none and
  // another line waits for a full buffer, it may go back to that MSHR, so
  // that a held set does not stop the fills of other sets.
  always_comb begin
    for (int unsigned e = 0; e < Installs; e++) begin
      yield_ok[e]     = valid_q[e] && pinned_q[e] && !installed_q[e] && !free_any && move_wait_i;
      release_o[e]    = valid_q[e] && pinned_q[e] && (way_found[e] || installed_q[e]);
      release_id_o[e] = rec_q[e].id;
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
  logic          [Installs-1:0] store_next;
  line_addr_t    [Installs-1:0] store_next_line;

  // Entries whose store wake is due next cycle. A store that joins in the
  // cycle its entry ends is left to the cycle after, to keep the join path
  // short.
  always_comb begin
    for (int unsigned e = 0; e < Installs; e++) begin
      store_next[e] = valid_q[e] && store_pend_q[e] && !store_ready[e] &&
                      (installed_q[e] || install_done[e]);
      store_next_line[e] = rec_q[e].addr;
    end
    if (move_valid_i && move_i.store && (move_i.kind == INSTALL_DROP ||
        (move_i.kind == INSTALL_UPGRADE && move_i.lost))) begin
      store_next[free_index]      = 1'b1;
      store_next_line[free_index] = move_i.addr;
    end
  end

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
      .store_next_i       (store_next),
      .store_next_line_i  (store_next_line),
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
      .store_wake_o       (store_wake_o),
      .store_line_o       (store_line_o)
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

  // Abort requests leave flops. The sequence number is taken in the cycle of
  // the error, so a request that arrives after its transaction has ended is
  // dropped as stale.
  abort_req_t abort_next;

  always_comb begin
    abort_next            = '0;
    abort_next.addr_valid = 1'b1;
    if (ecc_abort) begin
      abort_next.thread = ecc_abort_thread;
      abort_next.seq    = thread_state_i[ecc_abort_thread].seq;
      abort_next.cause  = CAUSE_ECC;
      abort_next.addr   = ecc_abort_addr;
    end else begin
      abort_next.thread = abort_thread;
      abort_next.seq    = thread_state_i[abort_thread].seq;
      abort_next.cause  = CAUSE_FABRIC;
      abort_next.addr   = rec_q[abort_entry].addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_o <= 1'b0;
      abort_o       <= '0;
    end else begin
      abort_valid_o <= ecc_abort || fabric_abort;
      if (ecc_abort || fabric_abort) begin
        abort_o <= abort_next;
      end
    end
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

  logic [Installs-1:0] store_pend_d;

  logic                placed;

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

  assign back_valid_o        = |yield;
  assign back_o              = rec_q[yield_entry];
  assign back_target_valid_o = target_valid_d[yield_entry];
  assign back_target_o       = target_d[yield_entry];
  assign back_store_o        = store_pend_d[yield_entry];

  assign vb_busy_o           = |vb_pending;
  assign vb_lock_o.valid     = vb_busy_o;
  assign vb_lock_o.addr      = rec_q[first_of(vb_pending)].addr;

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
      pinned_q       <= '0;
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
      for (int unsigned e = 0; e < Installs; e++) begin
        if (install_done[e]) begin
          installed_q[e] <= 1'b1;
          rec_q[e].way   <= (rec_q[e].kind == INSTALL_UPGRADE) ? rec_q[e].way : install_way[e];
        end
      end

      // Upgrades whose line is evicted or invalidated before they install
      for (int unsigned e = 0; e < Installs; e++) begin
        if (valid_q[e] && rec_q[e].kind == INSTALL_UPGRADE && !installed_q[e] &&
            ((evict_o && rec_q[e].addr == evict_addr_o) ||
             line_dropped(
                rec_q[e].addr, update_all_valid_i, update_all_i
            ))) begin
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
        if (release_o[e]) begin
          pinned_q[e] <= 1'b0;
        end
      end

      // Given back. The MSHR takes its fill slot again, and the entry keeps
      // the spare slot that the MSHR took at the hand-over.
      for (int unsigned e = 0; e < Installs; e++) begin
        if (yield[e]) begin
          valid_q[e]        <= 1'b0;
          pinned_q[e]       <= 1'b0;
          target_valid_q[e] <= '0;
          store_pend_q[e]   <= 1'b0;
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
        pinned_q[free_index] <= move_i.kind == INSTALL_FILL;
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

  a_one_yield :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(yield));

  a_yield_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |yield |-> yield[yield_entry]);

  a_yield_not_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (yield & done) == '0);

  a_join_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inst_join_i[0] |-> valid_q[inst_join_index_i[0]]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
