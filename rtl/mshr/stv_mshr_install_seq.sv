// =============================================================================
// stv_mshr_install_seq.sv : Install contexts, victim eviction and line write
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
    output logic          [        Installs-1:0]               install_done_o,
    output way_t          [        Installs-1:0]               install_way_o,
    output logic                                               evict_o,
    output line_addr_t                                         evict_addr_o,

    // Interlocks
    output line_lock_t [ Installs-1:0] victim_lock_o,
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

    // Transactional state
    input  thread_state_t [Threads-1:0] thread_state_i,
    input  flash_t                      flash_i,
    output logic                        ecc_abort_o,
    output thread_t                     ecc_abort_thread_o,
    output line_addr_t                  ecc_abort_addr_o,

    // RAS
    output logic       err_valid_o,
    output err_event_t err_o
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
    I_DECIDE     = 4'd13,
    I_FILL       = 4'd14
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
  line_data_t                         hold_data_q;
  line_mask_t                         hold_poison_q;

  // Fill poison of the line being written
  line_mask_t                         write_poison_q;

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
  logic [Contexts-1:0] set_busy;
  logic [Contexts-1:0] set_used;
  logic [Contexts-1:0] start;
  logic                flush_start;
  logic                entries_idle;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      set_busy[c] = 1'b0;
      set_used[c] = 1'b0;
      for (int unsigned other = 0; other < Contexts; other++) begin
        if (other != c && active[other] && cur_set[other] == cur_set[c]) begin
          set_used[c] = 1'b1;
          if (state_q[other] != I_VREQ) begin
            set_busy[c] = 1'b1;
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
  context_t                victim_index;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      victim_want[c] = state_q[c] == I_VREQ && !set_locked(cur_set[c], snp_set_lock_i) &&
          !set_busy[c];
    end
  end

  assign victim_grant = pick(victim_want, older_i);
  assign victim_index = index_of(victim_grant);
  assign victim_valid_o = |victim_want;
  assign victim_o.set = cur_set[victim_index];
  assign victim_o.way = flush_way_q;
  assign victim_o.forced = is_flush[victim_index];

  // ===========================================================================
  // Victim state, followed from its answer until the install
  // ===========================================================================

  // The victim answer shows the line as it was before the answer cycle. Every
  // later change of the way (lookups in flight, snoop actions, flashes) is
  // applied here, so the eviction always acts on the line as it is.
  line_state_t [Contexts-1:0] victim_next;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      way_t way;
      way            = (state_q[c] == I_VRSP) ? victim_rsp_i.way : victim_q[c].way;
      victim_next[c] = (state_q[c] == I_VRSP) ? victim_rsp_i.state : victim_q[c].state;
      for (int unsigned port = 0; port < UpdatePorts; port++) begin
        if (update_all_valid_i[port] && update_all_i[port].set == cur_set[c] &&
            update_all_i[port].way == way) begin
          unique case (update_all_i[port].kind)
            UPD_SET_READ: victim_next[c].rd = victim_next[c].rd | update_all_i[port].rd;
            UPD_SET_WRITE: begin
              victim_next[c].dirty = 1'b1;
              victim_next[c].wr    = victim_next[c].wr | update_all_i[port].wr;
            end
            UPD_CLEAN: victim_next[c].dirty = 1'b0;
            UPD_DOWNGRADE: begin
              victim_next[c].excl  = 1'b0;
              victim_next[c].dirty = 1'b0;
            end
            UPD_INVALIDATE: begin
              victim_next[c].valid = 1'b0;
              victim_next[c].rd    = '0;
              victim_next[c].wr    = '0;
            end
            default: ;
          endcase
        end
      end
      for (int unsigned t = 0; t < Threads; t++) begin
        if (flash_i.rollback[t] && victim_next[c].wr[t]) begin
          victim_next[c].valid = 1'b0;
        end
        if (flash_i.rollback[t] || flash_i.commit[t]) begin
          victim_next[c].rd[t] = 1'b0;
          victim_next[c].wr[t] = 1'b0;
        end
      end
    end
  end

  // Victim facts. A written victim goes to the victim buffer, and when its
  // owner commits first it is a dirty line and is written back instead. A line
  // with the error mark of a failed flash leaves poisoned as WB_FULL, clean or
  // shared alike, and never to the victim buffer.
  logic    [Contexts-1:0]              victim_valid;
  logic    [Contexts-1:0][Threads-1:0] victim_writers;
  thread_t [Contexts-1:0]              victim_owner;
  logic    [Contexts-1:0]              victim_bad_tag;
  logic    [Contexts-1:0][Threads-1:0] readers_left;
  logic    [Contexts-1:0]              victim_marked;
  logic    [Contexts-1:0]              victim_flush;
  logic    [Contexts-1:0]              need_read;
  logic    [Contexts-1:0]              need_vb;
  logic    [Contexts-1:0]              need_late_wb;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      victim_valid[c] = victim_q[c].state.valid;
      victim_writers[c] = victim_q[c].state.wr;
      victim_owner[c] = victim_writers[c][1];
      victim_bad_tag[c] = victim_q[c].tag_error &&
                          (victim_q[c].state.dirty || |victim_writers[c] || victim_q[c].state.error);
      readers_left[c] = victim_q[c].state.rd & ~(flash_i.commit | flash_i.rollback);
      victim_marked[c] = victim_valid[c] && victim_q[c].state.error;
      victim_flush[c]   = victim_valid[c] && !victim_bad_tag[c] &&
                          ((victim_q[c].state.dirty && !(|victim_writers[c])) || victim_marked[c]);
      need_read[c]      = victim_valid[c] && !victim_bad_tag[c] &&
                          (victim_q[c].state.dirty || |victim_writers[c] || victim_flush[c]);
      need_vb[c] = victim_valid[c] && |victim_writers[c] && !victim_bad_tag[c] && !victim_marked[c];
      need_late_wb[c] = victim_flush[c] && !wb_done_q[c];
    end
  end

  // ===========================================================================
  // Victim answer checks
  // ===========================================================================

  logic copy_conflict;
  logic fresh_victim;

  // A line with a clean copy under way or asked for is not evicted meanwhile
  assign copy_conflict = victim_rsp_i.state.valid &&
                         ((copy_lock_i.valid && copy_lock_i.addr == victim_rsp_i.addr) ||
                          (copy_wait_i.valid && copy_wait_i.addr == victim_rsp_i.addr));

  // A line installed by an entry that still wakes its loads is kept, so that
  // the loads find it.
  always_comb begin
    fresh_victim = 1'b0;
    for (int unsigned e = 0; e < Installs; e++) begin
      if (valid_i[e] && installed_i[e] && rec_i[e].addr == victim_rsp_i.addr &&
          victim_rsp_i.state.valid) begin
        fresh_victim = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Victim line read and writeback
  // ===========================================================================

  logic     hold_claim;
  context_t hold_claim_index;
  logic     flush_read;
  logic     ecc_abort;

  assign flush_read = state_q[FlushContext] == I_VRSP && victim_rsp_valid_i && !copy_conflict &&
                      !fresh_victim && victim_rsp_i.state.valid && victim_rsp_i.state.error &&
                      !victim_rsp_i.tag_error;

  // One context at a time reads its victim and keeps the data
  always_comb begin
    hold_claim       = 1'b0;
    hold_claim_index = '0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (!hold_claim && !hold_busy_q &&
          ((state_q[c] == I_DECIDE && need_read[c]) || (is_flush[c] && flush_read))) begin
        hold_claim       = 1'b1;
        hold_claim_index = context_t'(c);
      end
    end
  end

  assign line_rd_valid_o = hold_busy_q && state_q[hold_owner_q] == I_READ;
  always_comb begin
    line_rd_o      = '0;
    line_rd_o.kind = LINE_RD_EVICT;
    line_rd_o.set  = cur_set[hold_owner_q];
    line_rd_o.way  = victim_q[hold_owner_q].way;
    line_rd_o.addr = victim_q[hold_owner_q].addr;
  end

  assign ecc_abort = hold_busy_q && state_q[hold_owner_q] == I_READ_WAIT && line_rd_rsp_valid_i &&
                     victim_valid[hold_owner_q] && !victim_marked[hold_owner_q] &&
                     |victim_writers[hold_owner_q] && |line_rd_rsp_i.poison;

  assign wb_alloc_valid_o = hold_busy_q && state_q[hold_owner_q] == I_WB_ALLOC;
  always_comb begin
    wb_alloc_o        = '0;
    wb_alloc_o.kind   = wb_kind_q[hold_owner_q];
    wb_alloc_o.addr   = victim_q[hold_owner_q].addr;
    wb_alloc_o.data   = hold_data_q;
    wb_alloc_o.poison = wb_poison_all_q[hold_owner_q] ? '1 : hold_poison_q;
  end

  always_ff @(posedge clk_i) begin
    if (hold_busy_q && state_q[hold_owner_q] == I_READ_WAIT && line_rd_rsp_valid_i) begin
      hold_data_q   <= line_rd_rsp_i.data;
      hold_poison_q <= line_rd_rsp_i.poison;
    end
  end

  // ===========================================================================
  // Fill read and line write
  // ===========================================================================

  // The fill buffer has one read port, and its output holds the line until the
  // line write takes it. The next fill is read in the cycle the line write is
  // taken, or later. A clean victim asks for it from its decision cycle.
  logic     [Contexts-1:0] write_busy;
  logic     [Contexts-1:0] fill_want;
  logic     [Contexts-1:0] fill_grant;
  context_t                write_index;
  logic                    write_free;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      write_busy[c] = state_q[c] == I_WRITE;
      fill_want[c]  = state_q[c] == I_FILL ||
                      (state_q[c] == I_DECIDE && !need_read[c] && !is_flush[c]);
    end
  end

  assign write_index   = index_of(write_busy);
  assign write_free    = !(|write_busy) || line_wr_ready_i;
  assign fill_grant    = write_free ? pick(fill_want, older_i) : '0;

  assign ram_rd_o      = |fill_grant;
  assign ram_rd_slot_o = cur[index_of(fill_grant)].slot;

  always_ff @(posedge clk_i) begin
    if (ram_rd_o) begin
      write_poison_q <= slot_poison_i;
    end
  end

  assign line_wr_valid_o = |write_busy;
  always_comb begin
    line_wr_o        = '0;
    line_wr_o.set    = cur_set[write_index];
    line_wr_o.way    = victim_q[write_index].way;
    line_wr_o.addr   = cur[write_index].addr;
    line_wr_o.data   = ram_rd_data_i;
    line_wr_o.poison = write_poison_q;
  end

  // ===========================================================================
  // Line state updates
  // ===========================================================================

  // The install skips cycles with a commit or abort flash, so that the line
  // leaves in the state the flash gives it
  logic     [Contexts-1:0] commit_ready;
  logic     [Contexts-1:0] update_want;
  logic     [Contexts-1:0] update_grant;
  context_t                update_index;
  logic                    flash_any;

  assign flash_any = flash_i.commit != '0 || flash_i.rollback != '0;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      commit_ready[c] = state_q[c] == I_COMMIT && !set_locked(cur_set[c], snp_set_lock_i) &&
          !need_late_wb[c] && !flash_any;
      update_want[c]  = commit_ready[c] || state_q[c] == I_SET_WRITE ||
                        (state_q[c] == I_UPGRADE && settle_q[c] == '0);
    end
  end

  assign update_grant = pick(update_want, older_i);
  assign update_index = index_of(update_grant);

  logic [Contexts-1:0] fire;
  logic [Contexts-1:0] set_write_fire;
  logic [Contexts-1:0] upgrade_fire;
  logic [Contexts-1:0] install_done;

  // The victim buffer entry is set at the edge that clears the L1 line
  assign vb_insert_valid_o = |(update_grant & commit_ready & need_vb);

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      fire[c] = update_grant[c] && commit_ready[c] && (!need_vb[c] || vb_insert_ready_i);
      set_write_fire[c] = update_grant[c] && state_q[c] == I_SET_WRITE;
      upgrade_fire[c] = update_grant[c] && state_q[c] == I_UPGRADE && settle_q[c] == '0;
      install_done[c]   = (fire[c] && !is_flush[c] && cur[c].kind != INSTALL_VB) ||
                          set_write_fire[c] || upgrade_fire[c];
    end
  end

  always_comb begin
    vb_insert_o        = '0;
    vb_insert_o.owner  = victim_owner[update_index];
    vb_insert_o.addr   = victim_q[update_index].addr;
    vb_insert_o.data   = hold_data_q;
    vb_insert_o.poison = hold_poison_q;
  end

  // Signature insert of the read set that leaves
  assign sig_insert_valid_o  = |fire && victim_valid[update_index] && |readers_left[update_index];
  assign sig_insert_o.thread = readers_left[update_index];
  assign sig_insert_o.addr   = victim_q[update_index].addr;

  assign evict_o             = |fire && victim_valid[update_index];
  assign evict_addr_o        = victim_q[update_index].addr;

  // R bits for current, undoomed transactions of the targets
  logic     [Threads-1:0] install_readers;
  logic                   owner_write;
  // The update reads a few fields of the record
  // verilator lint_off UNUSEDSIGNAL
  install_t               upd_rec;
  // verilator lint_on UNUSEDSIGNAL

  assign upd_rec = cur[update_index];

  always_comb begin
    install_readers = '0;
    for (int unsigned t = 0; t < Targets; t++) begin
      thread_t thread;
      thread = target_i[entry_t'(update_index)][t].thread;
      if (update_index < context_t'(Installs) && target_valid_i[entry_t'(update_index)][t] &&
          target_i[entry_t'(update_index)][t].tracked &&
          target_i[entry_t'(update_index)][t].seq == thread_state_i[thread].seq &&
          thread_state_i[thread].active && !thread_state_i[thread].doomed &&
          !flash_i.commit[thread] && !flash_i.rollback[thread]) begin
        install_readers[thread] = 1'b1;
      end
    end
  end

  assign owner_write = upd_rec.owner_write && !flash_i.commit[upd_rec.owner] &&
                       !flash_i.rollback[upd_rec.owner];

  always_comb begin
    update_valid_o  = 1'b0;
    update_o        = '0;
    update_o.set    = cur_set[update_index];
    update_o.way    = victim_q[update_index].way;
    update_o.addr   = upd_rec.addr;
    update_o.thread = upd_rec.owner;
    if (fire[update_index] && is_flush[update_index]) begin
      update_valid_o = 1'b1;
      update_o.kind  = UPD_INVALIDATE;
      update_o.addr  = victim_q[update_index].addr;
    end else if (fire[update_index]) begin
      update_valid_o = 1'b1;
      update_o.kind = UPD_INSTALL;
      update_o.excl = upd_rec.excl || upd_rec.kind == INSTALL_VB;
      update_o.rd = upd_rec.kind == INSTALL_VB ? '0 : install_readers;
      update_o.wr    = (upd_rec.kind == INSTALL_VB && owner_write) ?
                       (Threads'(1) << upd_rec.owner) : '0;
    end else if (set_write_fire[update_index]) begin
      // A swap-back whose owner aborted meanwhile holds speculative data. It
      // stays locked from its install until this invalidate.
      update_valid_o = 1'b1;
      update_o.kind  = (rolled_i[entry_t'(update_index)] || flash_i.rollback[upd_rec.owner]) ?
                       UPD_INVALIDATE : UPD_SET_WRITE;
      update_o.wr = owner_write ? (Threads'(1) << upd_rec.owner) : '0;
    end else if (upgrade_fire[update_index]) begin
      update_valid_o = !upd_rec.lost;
      update_o.kind  = UPD_UPGRADE;
      update_o.way   = upd_rec.way;
      update_o.excl  = 1'b1;
    end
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
            if (victim_grant[c] && victim_ready_i) begin
              state_q[c] <= I_VRSP;
            end
          end

          I_VRSP: begin
            victim_q[c].way       <= victim_rsp_i.way;
            victim_q[c].addr      <= victim_rsp_i.addr;
            victim_q[c].tag_error <= victim_rsp_i.tag_error;
            if (!victim_rsp_valid_i || copy_conflict || fresh_victim) begin
              // No way, or the clean copy or a pending wake holds this line
              state_q[c] <= I_VREQ;
            end else if (is_flush[c] &&
                         !(victim_rsp_i.state.valid && victim_rsp_i.state.error)) begin
              state_q[c] <= I_IDLE;
            end else if (is_flush[c]) begin
              // Loads and stores have not updated a marked line since its mark
              // was set, so the flush needs no settling time
              lock_valid_q[c] <= 1'b1;
              lock_addr_q[c]  <= victim_rsp_i.addr;
              state_q[c]      <= victim_rsp_i.tag_error ? I_DECIDE : I_READ;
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
            if (settle_q[c] == 2'd1) begin
              state_q[c] <= I_DECIDE;
            end
          end

          // A victim that needs a read waits here for the read-out
          I_DECIDE: begin
            if (need_read[c]) begin
              if (hold_claim && hold_claim_index == context_t'(c)) begin
                state_q[c] <= I_READ;
              end
            end else if (is_flush[c]) begin
              state_q[c] <= I_COMMIT;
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
              end else begin
                state_q[c] <= is_flush[c] ? I_COMMIT : I_FILL;
              end
            end
          end

          I_WB_ALLOC: begin
            if (wb_alloc_ready_i) begin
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

          I_COMMIT: begin
            if (need_late_wb[c]) begin
              wb_kind_q[c] <= (|victim_q[c].state.rd && !victim_marked[c]) ? WB_KIND_KEEP_SHARED :
                                                                             WB_KIND_FULL;
              wb_poison_all_q[c] <= victim_marked[c];
              state_q[c] <= I_WB_ALLOC;
            end else if (fire[c]) begin
              lock_valid_q[c] <= 1'b0;
              if (hold_busy_q && hold_owner_q == context_t'(c)) begin
                hold_busy_q <= 1'b0;
              end
              state_q[c] <= (cur[c].kind == INSTALL_VB && !is_flush[c]) ? I_SET_WRITE : I_IDLE;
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
    end
  end

  assign ecc_abort_o        = ecc_abort;
  assign ecc_abort_thread_o = victim_owner[hold_owner_q];
  assign ecc_abort_addr_o   = victim_q[hold_owner_q].addr;

  // A dirty or written victim whose tag failed parity leaves without its data
  logic     [Contexts-1:0] tag_fatal;
  context_t                tag_fatal_index;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      tag_fatal[c] = state_q[c] == I_DECIDE && victim_valid[c] && victim_bad_tag[c];
    end
  end

  assign tag_fatal_index = index_of(tag_fatal);
  assign err_valid_o     = |tag_fatal;
  always_comb begin
    err_o            = '0;
    err_o.cls        = ERR_TAG_FATAL;
    err_o.unit       = UNIT_MSHR;
    err_o.addr_valid = 1'b1;
    err_o.addr       = {victim_q[tag_fatal_index].addr, OffsetBits'(0)};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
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

  a_wb_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid_o && !wb_alloc_ready_i |=> wb_alloc_valid_o && $stable(
      wb_alloc_o
  ));

  a_install_under_set_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && update_o.kind == UPD_INSTALL |-> !set_locked(
      update_o.set, snp_set_lock_i
  ));

  a_vb_insert_with_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_insert_valid_o && vb_insert_ready_i |-> update_valid_o && update_o.kind == UPD_INSTALL);

  // Contexts and their shared ports
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_busy));

  a_one_victim_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(check_answer));

  a_one_tag_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tag_fatal));

  a_flush_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active[FlushContext] |-> entries_idle);

  a_hold_owner_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (check_hold_user & ~check_owner) == '0);

  a_vb_insert_from_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_insert_valid_o |-> hold_busy_q && hold_owner_q == update_index);

  a_one_context_per_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !check_set_shared);

  // Error-marked lines
  a_marked_written_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |(fire & victim_marked & ~victim_bad_tag) |-> wb_done_q[update_index]);

  a_marked_wb_poisoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid_o && (is_flush[hold_owner_q] || victim_marked[hold_owner_q]) |->
      wb_alloc_o.kind == WB_KIND_FULL && wb_alloc_o.poison == '1);

  a_marked_not_in_vb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_insert_valid_o |-> !victim_marked[update_index]);

  a_flush_invalidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && is_flush[update_index] |-> update_o.kind == UPD_INVALIDATE);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
