// =============================================================================
// stv_mshr_install_seq.sv : Install contexts, fill write and line updates
// =============================================================================

module stv_mshr_install_seq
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

    // Install buffer entries
    input  logic          [        Installs-1:0]               valid_i,
    input  logic          [        Installs-1:0]               installed_i,
    // Not every field of a record is read
    // verilator lint_off UNUSEDSIGNAL
    input  install_t      [        Installs-1:0]               rec_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [        Installs-1:0][ Targets-1:0] target_valid_i,
    // Only the thread, tracked flag and sequence number of a target are read
    // verilator lint_off UNUSEDSIGNAL
    input  target_t       [        Installs-1:0][ Targets-1:0] target_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [        Installs-1:0][Installs-1:0] older_i,
    input  logic          [        Installs-1:0]               rolled_i,
    input  logic                                               move_valid_i,
    input  logic          [InstallIndexBits-1:0]               move_entry_i,
    input  install_kind_e                                      move_kind_i,
    input  line_addr_t                                         move_addr_i,
    output logic          [        Installs-1:0]               install_done_o,
    output way_t          [        Installs-1:0]               install_way_o,
    input  logic          [        Installs-1:0]               yield_i,
    output logic          [        Installs-1:0]               yield_o,
    output logic          [InstallIndexBits-1:0]               yield_entry_o,
    output logic          [        Installs-1:0]               way_found_o,
    output logic                                               evict_o,
    output line_addr_t                                         evict_addr_o,

    // Interlocks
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

    // Transactional state
    input  thread_state_t [Threads-1:0] thread_state_i,
    input  flash_t                      flash_i,
    output logic                        ecc_abort_o,
    output thread_t                     ecc_abort_thread_o,
    output line_addr_t                  ecc_abort_addr_o
);

  localparam int unsigned SetBits = set_bits(Cfg);
  // Lookups that missed the lock update the line at the latest at the edge
  // after the lock appears
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned Contexts = Installs + 1;
  localparam int unsigned FlushContext = Installs;
  localparam int unsigned ContextBits = $clog2(Contexts);

  typedef logic [InstallIndexBits-1:0] entry_t;
  typedef logic [ContextBits-1:0] context_t;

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

  // ===========================================================================
  // Contexts
  // ===========================================================================

  // Context e installs entry e, and the last context runs flushes. A flush
  // runs alone, so it never meets an install on a shared port.
  install_state_e [Contexts-1:0]      state_q;
  logic           [Contexts-1:0][1:0] settle_q;
  victim_rsp_t    [Contexts-1:0]      victim_q;
  logic           [Contexts-1:0]      lock_valid_q;
  line_addr_t     [Contexts-1:0]      lock_addr_q;
  logic           [Contexts-1:0]      wb_done_q;
  logic           [Contexts-1:0]      written_q;
  wb_kind_e       [Contexts-1:0]      wb_kind_q;
  logic           [Contexts-1:0]      wb_poison_all_q;
  set_t                               flush_set_q;
  way_t                               flush_way_q;

  // Victim data read-out, owned by one context from its line read to its end
  logic                               hold_busy_q;
  context_t                           hold_owner_q;

  // Not every field of a record is read
  // verilator lint_off UNUSEDSIGNAL
  install_t       [Contexts-1:0]      cur;
  // verilator lint_on UNUSEDSIGNAL
  set_t           [Contexts-1:0]      cur_set;
  logic           [Contexts-1:0]      is_flush;
  logic           [Contexts-1:0]      active;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      is_flush[c] = c == FlushContext;
      cur[c]      = (c < Installs) ? rec_i[entry_t'(c)] : '0;
      cur_set[c]  = is_flush[c] ? flush_set_q : set_of(cur[c].addr);
      active[c]   = state_q[c] != I_IDLE;
    end
  end

  // Priority of contexts on shared ports: the flush, then the oldest entry
  function automatic logic [Contexts-1:0] pick(logic [Contexts-1:0] want,
                                               logic [Installs-1:0][Installs-1:0] older);
    logic [Contexts-1:0] chosen;
    chosen = '0;
    if (want[FlushContext]) begin
      chosen[FlushContext] = 1'b1;
    end else begin
      logic [Installs-1:0] candidates;
      logic                found;
      candidates = oldest(want[Installs-1:0], older);
      found      = 1'b0;
      for (int unsigned c = 0; c < Installs; c++) begin
        if (candidates[c] && !found) begin
          chosen[c] = 1'b1;
          found     = 1'b1;
        end
      end
    end
    return chosen;
  endfunction

  function automatic context_t index_of(logic [Contexts-1:0] onehot);
    context_t index;
    index = '0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (onehot[c]) begin
        index = context_t'(c);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Start and set interlock
  // ===========================================================================

  // Two contexts never hold one set. A victim request waits while another
  // context has a victim or an upgrade in the set, and an upgrade waits for
  // every other context of its set, so no install meets a way that another
  // one is about to change.
  logic [Contexts-1:0]                        set_busy;
  logic [Contexts-1:0]                        set_used;
  logic [Contexts-1:0]                        set_held;
  logic [Contexts-1:0]                        start;
  logic                                       flush_start;
  logic                                       entries_idle;

  // Set compares, snoop set locks and copy ways of every context are
  // registered from the sets that the contexts will hold, so that the victim
  // request leaves its flops through the choice alone. The locks and copy
  // ways are one cycle old, which is safe because a snoop raises its set lock
  // a cycle ahead and the victim answer is checked against the copy requests
  // of its own cycle.
  set_t [Contexts-1:0]                        next_set;
  logic [Contexts-1:0][         Contexts-1:0] same_set_q;
  logic [Contexts-1:0]                        snp_locked_q;
  logic [Contexts-1:0][(1 << WayBitsMax)-1:0] held_q;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (is_flush[c]) begin
        next_set[c] = (state_q[c] == I_IDLE && flush_start) ? flush_set_i : flush_set_q;
      end else if (move_valid_i && move_entry_i == entry_t'(c)) begin
        next_set[c] = set_of(move_addr_i);
      end else begin
        next_set[c] = cur_set[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_set_q   <= '0;
      snp_locked_q <= '0;
      held_q       <= '0;
    end else begin
      for (int unsigned c = 0; c < Contexts; c++) begin
        for (int unsigned other = 0; other < Contexts; other++) begin
          same_set_q[c][other] <= next_set[c] == next_set[other];
        end
        snp_locked_q[c] <= set_locked(next_set[c], snp_set_lock_i);
        held_q[c]       <= '0;
        if (copy_lock_i.valid && set_of(copy_lock_i.addr) == next_set[c]) begin
          held_q[c][copy_lock_way_i] <= 1'b1;
        end
        if (copy_wait_i.valid && set_of(copy_wait_i.addr) == next_set[c]) begin
          held_q[c][copy_wait_way_i] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      set_busy[c] = 1'b0;
      set_used[c] = 1'b0;
      set_held[c] = 1'b0;
      for (int unsigned other = 0; other < Contexts; other++) begin
        if (other != c && active[other] && same_set_q[c][other]) begin
          set_used[c] = 1'b1;
          if (state_q[other] != I_VREQ) begin
            set_busy[c] = 1'b1;
          end
          if (!(state_q[other] inside {I_VREQ, I_VWAIT, I_VRSP})) begin
            set_held[c] = 1'b1;
          end
        end
      end
    end
  end

  // A flush goes ahead of installs that have not started. It ends with the
  // line invalid, so the installs wait for at most one flush per marked line.
  assign entries_idle = !(|active[Installs-1:0]);
  assign flush_start  = !active[FlushContext] && flush_valid_i && entries_idle;

  // A fill or swap-back starts at the edge that writes its entry
  always_comb begin
    start = '0;
    for (int unsigned e = 0; e < Installs; e++) begin
      start[e] = !active[e] && !active[FlushContext] && !flush_valid_i &&
                 ((valid_i[e] && !installed_i[e] &&
                   (rec_i[e].kind != INSTALL_UPGRADE || !set_used[e])) ||
                  (move_valid_i && move_entry_i == entry_t'(e) &&
                   move_kind_i inside {INSTALL_FILL, INSTALL_VB}));
    end
  end

  // The flush shares the lock slot of entry 0, because it runs alone
  always_comb begin
    for (int unsigned e = 0; e < Installs; e++) begin
      victim_lock_o[e].valid = lock_valid_q[e];
      victim_lock_o[e].addr  = lock_addr_q[e];
    end
    if (lock_valid_q[FlushContext]) begin
      victim_lock_o[0].valid = 1'b1;
      victim_lock_o[0].addr  = lock_addr_q[FlushContext];
    end
  end

  // ===========================================================================
  // Victim requests
  // ===========================================================================

  logic     [Contexts-1:0] victim_want;
  logic     [Contexts-1:0] victim_grant;
  logic     [Contexts-1:0] retry_wait_q;
  context_t                victim_index;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      victim_want[c] = state_q[c] == I_VREQ && !snp_locked_q[c] && !set_busy[c];
    end
  end

  assign victim_grant   = pick(victim_want & ~retry_wait_q, older_i);
  assign victim_index   = index_of(victim_grant);
  assign victim_valid_o = |victim_grant;

  // The ways held by the copy engine are kept out of the choice
  always_comb begin
    victim_o        = '0;
    victim_o.set    = cur_set[victim_index];
    victim_o.way    = flush_way_q;
    victim_o.forced = is_flush[victim_index];
    victim_o.held   = held_q[victim_index];
  end

  // ===========================================================================
  // Victim state and facts
  // ===========================================================================

  line_state_t [Contexts-1:0]              victim_next;
  logic        [Contexts-1:0]              victim_valid;
  thread_t     [Contexts-1:0]              victim_owner;
  logic        [Contexts-1:0][Threads-1:0] readers_left;
  logic        [Contexts-1:0][Threads-1:0] readers_active;
  logic        [Contexts-1:0]              victim_marked;
  logic        [Contexts-1:0]              victim_flush;
  logic        [Contexts-1:0]              need_read;
  logic        [Contexts-1:0]              need_vb;
  logic        [Contexts-1:0]              need_late_wb;
  logic                                    copy_conflict;
  logic                                    fresh_victim;

  logic                                    hold_claim;
  logic                                    owner_wb_alloc_valid;
  wb_alloc_t                               owner_wb_alloc;
  context_t                                hold_claim_index;
  logic                                    ecc_abort;
  line_data_t                              hold_data;
  line_mask_t                              hold_poison;

  stv_mshr_victim #(
      .Cfg(Cfg)
  ) u_victim (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .state_i            (state_q),
      .set_i              (cur_set),
      .victim_i           (victim_q),
      .wb_done_i          (wb_done_q),
      .valid_i            (valid_i),
      .installed_i        (installed_i),
      .rec_i              (rec_i),
      .victim_rsp_i       (victim_rsp_i),
      .copy_lock_i        (copy_lock_i),
      .copy_wait_i        (copy_wait_i),
      .update_all_valid_i (update_all_valid_i),
      .update_all_i       (update_all_i),
      .flash_i            (flash_i),
      .victim_next_o      (victim_next),
      .victim_valid_o     (victim_valid),
      .victim_owner_o     (victim_owner),
      .readers_left_o     (readers_left),
      .victim_marked_o    (victim_marked),
      .victim_flush_o     (victim_flush),
      .need_read_o        (need_read),
      .need_vb_o          (need_vb),
      .need_late_wb_o     (need_late_wb),
      .copy_conflict_o    (copy_conflict),
      .fresh_victim_o     (fresh_victim),
      .hold_busy_i        (hold_busy_q),
      .hold_owner_i       (hold_owner_q),
      .wb_kind_i          (wb_kind_q),
      .wb_poison_all_i    (wb_poison_all_q),
      .victim_rsp_valid_i (victim_rsp_valid_i),
      .line_rd_valid_o    (line_rd_valid_o),
      .line_rd_o          (line_rd_o),
      .line_rd_rsp_valid_i(line_rd_rsp_valid_i),
      .line_rd_rsp_i      (line_rd_rsp_i),
      .wb_alloc_valid_o   (owner_wb_alloc_valid),
      .wb_alloc_o         (owner_wb_alloc),
      .hold_claim_o       (hold_claim),
      .hold_claim_index_o (hold_claim_index),
      .ecc_abort_o        (ecc_abort),
      .hold_data_o        (hold_data),
      .hold_poison_o      (hold_poison)
  );

  // Refused victim answers, and requests behind another install of the set
  // that has its victim. Only one context has an answer in a cycle, and the
  // install that holds the set never waits behind another, so at most one
  // context yields. The yielding entry is picked from the flops alone, so
  // that the late victim answer only enables the give-back.
  logic [Contexts-1:0] refused;
  logic [Contexts-1:0] yielding;
  logic                answering;

  always_comb begin
    answering     = 1'b0;
    yield_entry_o = '0;
    for (int unsigned e = 0; e < Installs; e++) begin
      if (state_q[e] == I_VREQ && set_held[e]) begin
        yield_entry_o = entry_t'(e);
      end
    end
    for (int unsigned e = 0; e < Installs; e++) begin
      if (state_q[e] == I_VRSP) begin
        answering     = 1'b1;
        yield_entry_o = entry_t'(e);
      end
    end
  end

  // A store performed as copy-waiting in the cycle of the choice or of the
  // answer shows its copy request only after the answer, so the install gives
  // the way up if a request names it at the answer or while the line settles.
  logic [Contexts-1:0] copy_kept;
  logic [Contexts-1:0] copy_claimed;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      copy_kept[c]    = 1'b0;
      copy_claimed[c] = 1'b0;
      for (int unsigned slot = 0; slot < CopyKeepSlots; slot++) begin
        if (copy_keep_i[slot].valid && copy_keep_i[slot].set == cur_set[c]) begin
          copy_kept[c]    = copy_kept[c] || copy_keep_i[slot].way == victim_rsp_i.way;
          copy_claimed[c] = copy_claimed[c] || copy_keep_i[slot].way == victim_q[c].way;
        end
      end
      copy_kept[c] = copy_kept[c] && !is_flush[c] && victim_rsp_i.state.valid;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      refused[c] = state_q[c] == I_VRSP &&
          (!victim_rsp_valid_i || copy_conflict || fresh_victim || copy_kept[c]);
      if (is_flush[c]) begin
        yielding[c] = 1'b0;
      end else if (answering) begin
        yielding[c] = refused[c] && yield_i[entry_t'(c)];
      end else begin
        yielding[c] = state_q[c] == I_VREQ && set_held[c] && yield_i[entry_t'(c)];
      end
    end
  end

  // A refused install asks again after two or three cycles in turn, so that
  // its samples of the held ways cannot stay in step with a periodic store
  // stream and miss every cycle in which a way is free
  logic [Contexts-1:0] retry_skew_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_skew_q <= '0;
      retry_wait_q <= '0;
    end else begin
      retry_wait_q <= refused & retry_skew_q;
      retry_skew_q <= retry_skew_q ^ refused;
    end
  end

  // R bits of a thread outside a live transaction can only come from an
  // upset. They are not inserted, because a doomed thread gets no flash when
  // it closes and the entry would reach its next transaction.
  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        readers_active[c][t] = readers_left[c][t] && thread_state_i[t].active &&
            !thread_state_i[t].doomed;
      end
    end
  end

  // ===========================================================================
  // Fill write and line state updates
  // ===========================================================================

  logic     [Contexts-1:0] fill_grant;
  logic     [Contexts-1:0] fire;
  logic     [Contexts-1:0] set_write_fire;
  logic     [Contexts-1:0] upgrade_fire;
  logic     [Contexts-1:0] install_done;
  context_t                update_index;
  context_t                offer_index;
  logic     [Contexts-1:0] vb_hold;

  stv_mshr_install_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .state_i           (state_q),
      .settle_i          (settle_q),
      .need_read_i       (need_read),
      .rec_i             (cur),
      .set_i             (cur_set),
      .victim_i          (victim_q),
      .older_i           (older_i),
      .rolled_i          (rolled_i),
      .fill_grant_o      (fill_grant),
      .fire_o            (fire),
      .set_write_fire_o  (set_write_fire),
      .upgrade_fire_o    (upgrade_fire),
      .install_done_o    (install_done),
      .update_index_o    (update_index),
      .offer_index_o     (offer_index),
      .vb_hold_o         (vb_hold),
      .victim_valid_i    (victim_valid),
      .victim_owner_i    (victim_owner),
      .readers_left_i    (readers_active),
      .need_vb_i         (need_vb),
      .need_late_wb_i    (need_late_wb),
      .hold_data_i       (hold_data),
      .hold_poison_i     (hold_poison),
      .target_valid_i    (target_valid_i),
      .target_i          (target_i),
      .snp_set_lock_i    (snp_set_lock_i),
      .ram_rd_o          (ram_rd_o),
      .ram_rd_slot_o     (ram_rd_slot_o),
      .slot_poison_i     (slot_poison_i),
      .line_wr_valid_o   (line_wr_valid_o),
      .line_wr_o         (line_wr_o),
      .line_wr_done_i    (line_wr_done_i),
      .update_valid_o    (update_valid_o),
      .update_o          (update_o),
      .evict_o           (evict_o),
      .evict_addr_o      (evict_addr_o),
      .sig_insert_valid_o(sig_insert_valid_o),
      .sig_insert_o      (sig_insert_o),
      .vb_insert_valid_o (vb_insert_valid_o),
      .vb_insert_o       (vb_insert_o),
      .vb_insert_ready_i (vb_insert_ready_i),
      .update_all_valid_i(update_all_valid_i),
      .update_all_i      (update_all_i),
      .thread_state_i    (thread_state_i),
      .flash_i           (flash_i)
  );

  // ===========================================================================
  // Writeback allocation
  // ===========================================================================

  // The owner's request is copied into flops as it enters I_WB_ALLOC, so that
  // it leaves without the owner mux
  logic       wb_alloc_q;
  wb_kind_e   wb_alloc_kind_q;
  logic       wb_alloc_all_q;
  line_addr_t wb_alloc_addr_q;

  assign wb_alloc_valid_o = wb_alloc_q;

  always_comb begin
    wb_alloc_o        = '0;
    wb_alloc_o.kind   = wb_alloc_kind_q;
    wb_alloc_o.addr   = wb_alloc_addr_q;
    wb_alloc_o.data   = hold_data;
    wb_alloc_o.poison = wb_alloc_all_q ? '1 : hold_poison;
  end

  // ===========================================================================
  // Sequencer state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= '{default: I_IDLE};
      settle_q        <= '0;
      victim_q        <= '0;
      lock_valid_q    <= '0;
      lock_addr_q     <= '0;
      wb_done_q       <= '0;
      written_q       <= '0;
      wb_kind_q       <= '{default: WB_KIND_FULL};
      wb_poison_all_q <= '0;
      flush_set_q     <= '0;
      flush_way_q     <= '0;
      hold_busy_q     <= 1'b0;
      hold_owner_q    <= '0;
      wb_alloc_q      <= 1'b0;
      wb_alloc_kind_q <= WB_KIND_FULL;
      wb_alloc_all_q  <= 1'b0;
      wb_alloc_addr_q <= '0;
    end else begin
      if (hold_claim) begin
        hold_busy_q  <= 1'b1;
        hold_owner_q <= hold_claim_index;
      end

      for (int unsigned c = 0; c < Contexts; c++) begin
        victim_q[c].state <= victim_next[c];

        unique case (state_q[c])
          I_IDLE: begin
            if (is_flush[c] && flush_start) begin
              flush_set_q  <= flush_set_i;
              flush_way_q  <= flush_way_i;
              wb_done_q[c] <= 1'b0;
              written_q[c] <= 1'b0;
              state_q[c]   <= I_VREQ;
            end else if (start[c]) begin
              wb_done_q[c] <= 1'b0;
              written_q[c] <= 1'b0;
              if (valid_i[c] && cur[c].kind == INSTALL_UPGRADE) begin
                state_q[c]      <= I_UPGRADE;
                settle_q[c]     <= 2'(SettleCycles);
                lock_valid_q[c] <= !cur[c].lost;
                lock_addr_q[c]  <= cur[c].addr;
              end else begin
                state_q[c] <= I_VREQ;
              end
            end
          end

          I_VREQ: begin
            if (yielding[c]) begin
              state_q[c] <= I_IDLE;
            end else if (victim_grant[c] && victim_ready_i) begin
              state_q[c] <= I_VWAIT;
            end
          end

          // The victim answer leaves flops two cycles after the request
          I_VWAIT: state_q[c] <= I_VRSP;

          I_VRSP: begin
            victim_q[c].way  <= victim_rsp_i.way;
            victim_q[c].addr <= victim_rsp_i.addr;
            if (yielding[c]) begin
              state_q[c] <= I_IDLE;
            end else if (refused[c]) begin
              // No answer, or the clean copy or a pending wake holds this line
              state_q[c] <= I_VREQ;
            end else if (is_flush[c] &&
                         !(victim_rsp_i.state.valid && victim_rsp_i.state.error)) begin
              state_q[c] <= I_IDLE;
            end else if (is_flush[c]) begin
              // Loads and stores have not updated a marked line since its mark
              // was set, so the flush needs no settling time
              lock_valid_q[c] <= 1'b1;
              lock_addr_q[c]  <= victim_rsp_i.addr;
              state_q[c]      <= I_READ;
            end else if (!victim_rsp_i.state.valid) begin
              state_q[c] <= I_FILL;
            end else begin
              // Lock the line and let lookups in flight finish
              lock_valid_q[c] <= 1'b1;
              lock_addr_q[c]  <= victim_rsp_i.addr;
              settle_q[c]     <= 2'(SettleCycles);
              state_q[c]      <= I_SETTLE;
            end
          end

          I_SETTLE: begin
            settle_q[c] <= settle_q[c] - 1'b1;
            if (copy_claimed[c]) begin
              lock_valid_q[c] <= 1'b0;
              state_q[c]      <= I_VREQ;
            end else if (settle_q[c] == 2'd1) begin
              state_q[c] <= I_DECIDE;
            end
          end

          // A victim that needs a read waits here for the read-out
          I_DECIDE: begin
            if (need_read[c]) begin
              if (hold_claim && hold_claim_index == context_t'(c)) begin
                state_q[c] <= I_READ;
              end
            end else begin
              state_q[c] <= fill_grant[c] ? I_WRITE : I_FILL;
            end
          end

          I_READ: begin
            if (line_rd_ready_i) begin
              state_q[c] <= I_READ_WAIT;
            end
          end

          I_READ_WAIT: begin
            if (line_rd_rsp_valid_i) begin
              wb_kind_q[c] <= (|victim_q[c].state.rd && !victim_marked[c]) ? WB_KIND_KEEP_SHARED :
                                                                             WB_KIND_FULL;
              wb_poison_all_q[c] <= victim_marked[c];
              if (ecc_abort) begin
                // The abort invalidates the line, so the victim is chosen again
                lock_valid_q[c] <= 1'b0;
                hold_busy_q     <= 1'b0;
                state_q[c]      <= I_VREQ;
              end else if (victim_flush[c]) begin
                state_q[c] <= I_WB_ALLOC;
                wb_alloc_q <= 1'b1;
                wb_alloc_kind_q <= (|victim_q[c].state.rd && !victim_marked[c]) ?
                    WB_KIND_KEEP_SHARED : WB_KIND_FULL;
                wb_alloc_all_q <= victim_marked[c];
                wb_alloc_addr_q <= victim_q[c].addr;
              end else begin
                state_q[c] <= is_flush[c] ? I_COMMIT : I_FILL;
              end
            end
          end

          I_WB_ALLOC: begin
            if (wb_alloc_ready_i) begin
              wb_alloc_q   <= 1'b0;
              wb_done_q[c] <= 1'b1;
              state_q[c]   <= (written_q[c] || is_flush[c]) ? I_COMMIT : I_FILL;
            end
          end

          I_FILL: begin
            if (fill_grant[c]) begin
              state_q[c] <= I_WRITE;
            end
          end

          I_WRITE: begin
            if (line_wr_ready_i) begin
              state_q[c] <= I_WRITE_WAIT;
            end
          end

          I_WRITE_WAIT: begin
            if (line_wr_done_i) begin
              written_q[c] <= 1'b1;
              state_q[c]   <= I_COMMIT;
            end
          end

          // A victim that the victim buffer holds is not written back, even
          // when a commit turns it into a dirty line meanwhile
          I_COMMIT: begin
            if (fire[c]) begin
              lock_valid_q[c] <= 1'b0;
              if (hold_busy_q && hold_owner_q == context_t'(c)) begin
                hold_busy_q <= 1'b0;
              end
              state_q[c] <= (cur[c].kind == INSTALL_VB && !is_flush[c]) ? I_SET_WRITE : I_IDLE;
            end else if (need_late_wb[c] && !vb_hold[c]) begin
              wb_kind_q[c] <= (|victim_q[c].state.rd && !victim_marked[c]) ? WB_KIND_KEEP_SHARED :
                                                                             WB_KIND_FULL;
              wb_poison_all_q[c] <= victim_marked[c];
              state_q[c] <= I_WB_ALLOC;
              wb_alloc_q <= 1'b1;
              wb_alloc_kind_q <= (|victim_q[c].state.rd && !victim_marked[c]) ?
                  WB_KIND_KEEP_SHARED : WB_KIND_FULL;
              wb_alloc_all_q <= victim_marked[c];
              wb_alloc_addr_q <= victim_q[c].addr;
            end
          end

          I_SET_WRITE: begin
            if (set_write_fire[c]) begin
              state_q[c] <= I_IDLE;
            end
          end

          I_UPGRADE: begin
            if (settle_q[c] != '0) begin
              settle_q[c] <= settle_q[c] - 1'b1;
            end else if (upgrade_fire[c]) begin
              lock_valid_q[c] <= 1'b0;
              state_q[c]      <= I_IDLE;
            end
          end

          default: state_q[c] <= I_IDLE;
        endcase
      end
    end
  end

  // ===========================================================================
  // Results for the entries
  // ===========================================================================

  always_comb begin
    for (int unsigned e = 0; e < Installs; e++) begin
      install_done_o[e] = install_done[e];
      install_way_o[e]  = victim_q[e].way;
      yield_o[e]        = yielding[e];
      way_found_o[e]    = !(state_q[e] inside {I_IDLE, I_VREQ, I_VWAIT, I_VRSP});
    end
  end

  assign ecc_abort_o        = ecc_abort;
  assign ecc_abort_thread_o = victim_owner[hold_owner_q];
  assign ecc_abort_addr_o   = victim_q[hold_owner_q].addr;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  set_lock_t [LockSlots-1:0] snp_lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_lock_q <= '0;
    end else begin
      snp_lock_q <= snp_set_lock_i;
    end
  end

  logic [Contexts-1:0] check_answer;
  logic [Contexts-1:0] check_hold_user;
  logic [Contexts-1:0] check_owner;
  logic                check_set_shared;

  always_comb begin
    check_owner      = '0;
    check_set_shared = 1'b0;
    if (hold_busy_q) begin
      check_owner[hold_owner_q] = 1'b1;
    end
    for (int unsigned c = 0; c < Contexts; c++) begin
      check_answer[c]    = state_q[c] == I_VRSP;
      check_hold_user[c] = state_q[c] inside {I_READ, I_READ_WAIT, I_WB_ALLOC};
      for (int unsigned other = 0; other < Contexts; other++) begin
        if (other != c && !(state_q[c] inside {I_IDLE, I_VREQ}) &&
            !(state_q[other] inside {I_IDLE, I_VREQ}) && cur_set[c] == cur_set[other]) begin
          check_set_shared = 1'b1;
        end
      end
    end
  end

  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET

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

  a_wb_alloc_from_flops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid_o == owner_wb_alloc_valid &&
      (!wb_alloc_valid_o || wb_alloc_o == owner_wb_alloc));

  a_wb_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid_o && !wb_alloc_ready_i |=> wb_alloc_valid_o && $stable(
      wb_alloc_o
  ));

  a_install_under_set_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && update_o.kind == UPD_INSTALL |-> !set_locked(
      update_o.set, snp_lock_q
  ));

  // The line of a taken victim buffer insert stays locked until its install
  // leaves
  a_vb_insert_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_insert_valid_o && vb_insert_ready_i |=> lock_valid_q[$past(
      offer_index
  )]);

  // Contexts and their shared ports
  a_one_victim_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(check_answer));

  a_flush_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active[FlushContext] |-> entries_idle);

  a_hold_owner_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (check_hold_user & ~check_owner) == '0);

  a_vb_insert_from_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_insert_valid_o |-> hold_busy_q && hold_owner_q == offer_index);

  a_one_context_per_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !check_set_shared);

  // Error-marked lines
  a_marked_written_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |(fire & victim_marked) |-> wb_done_q[update_index]);

  a_marked_wb_poisoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid_o && (is_flush[hold_owner_q] || victim_marked[hold_owner_q]) |->
      wb_alloc_o.kind == WB_KIND_FULL && wb_alloc_o.poison == '1);

  a_marked_not_in_vb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_insert_valid_o |-> !victim_marked[offer_index]);

  a_flush_invalidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && is_flush[update_index] |-> update_o.kind == UPD_INVALIDATE);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
