// =============================================================================
// stv_mshr_install_write.sv : Fill write and line state updates of installs
// =============================================================================

module stv_mshr_install_write
  import stv_pkg::*;
  import stv_mshr_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg,
    localparam int unsigned Installs = Cfg.InstallEntries,
    localparam int unsigned Targets = Cfg.MshrTargets,
    localparam int unsigned InstallIndexBits = (Installs > 1) ? $clog2(Installs) : 1,
    localparam int unsigned Contexts = Installs + 1,
    localparam int unsigned ContextBits = $clog2(Contexts)
) (
    input logic clk_i,
    input logic rst_ni,

    // Contexts
    input  install_state_e [   Contexts-1:0]               state_i,
    input  logic           [   Contexts-1:0][         1:0] settle_i,
    input  logic           [   Contexts-1:0]               need_read_i,
    // Not every field of a record is read
    // verilator lint_off UNUSEDSIGNAL
    input  install_t       [   Contexts-1:0]               rec_i,
    // verilator lint_on UNUSEDSIGNAL
    input  set_t           [   Contexts-1:0]               set_i,
    input  victim_rsp_t    [   Contexts-1:0]               victim_i,
    input  logic           [   Installs-1:0][Installs-1:0] older_i,
    input  logic           [   Installs-1:0]               rolled_i,
    output logic           [   Contexts-1:0]               fill_grant_o,
    output logic           [   Contexts-1:0]               fire_o,
    output logic           [   Contexts-1:0]               set_write_fire_o,
    output logic           [   Contexts-1:0]               upgrade_fire_o,
    output logic           [   Contexts-1:0]               install_done_o,
    output logic           [ContextBits-1:0]               update_index_o,

    // Victim facts and data
    input logic       [Contexts-1:0]              victim_valid_i,
    input thread_t    [Contexts-1:0]              victim_owner_i,
    input logic       [Contexts-1:0][Threads-1:0] readers_left_i,
    input logic       [Contexts-1:0]              need_vb_i,
    input logic       [Contexts-1:0]              need_late_wb_i,
    input line_data_t                             hold_data_i,
    input line_mask_t                             hold_poison_i,

    // Wakes of the entries
    input logic    [Installs-1:0][Targets-1:0] target_valid_i,
    // Only the thread, tracked flag and sequence number of a target are read
    // verilator lint_off UNUSEDSIGNAL
    input target_t [Installs-1:0][Targets-1:0] target_i,
    // verilator lint_on UNUSEDSIGNAL

    // Interlocks
    input set_lock_t [LockSlots-1:0] snp_set_lock_i,

    // Fill buffer and data array
    output logic            ram_rd_o,
    output slot_t           ram_rd_slot_o,
    input  line_data_t      ram_rd_data_i,
    input  line_mask_t      slot_poison_i,
    output logic            line_wr_valid_o,
    output line_write_req_t line_wr_o,
    input  logic            line_wr_ready_i,

    // Line state, signatures and victim buffer
    output logic         update_valid_o,
    output line_update_t update_o,
    output logic         evict_o,
    output line_addr_t   evict_addr_o,
    output logic         sig_insert_valid_o,
    output sig_insert_t  sig_insert_o,
    output logic         vb_insert_valid_o,
    output vb_insert_t   vb_insert_o,
    input  logic         vb_insert_ready_i,

    // Transactional state
    input thread_state_t [Threads-1:0] thread_state_i,
    input flash_t                      flash_i
);

  localparam int unsigned FlushContext = Installs;

  typedef logic [InstallIndexBits-1:0] entry_t;
  typedef logic [ContextBits-1:0] context_t;

  logic [Contexts-1:0] is_flush;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      is_flush[c] = c == FlushContext;
    end
  end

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

  // Fill poison of the line being written
  line_mask_t                write_poison_q;

  // ===========================================================================
  // Fill read and line write
  // ===========================================================================

  // The fill buffer has one read port, and its output holds the line until the
  // line write takes it. The next fill is read in the cycle the line write is
  // taken, or later. A clean victim asks for it from its decision cycle.
  logic       [Contexts-1:0] write_busy;
  logic       [Contexts-1:0] fill_want;
  context_t                  write_index;
  logic                      write_free;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      write_busy[c] = state_i[c] == I_WRITE;
      fill_want[c]  = state_i[c] == I_FILL ||
                      (state_i[c] == I_DECIDE && !need_read_i[c] && !is_flush[c]);
    end
  end

  assign write_index   = index_of(write_busy);
  assign write_free    = !(|write_busy) || line_wr_ready_i;
  assign fill_grant_o  = write_free ? pick(fill_want, older_i) : '0;

  assign ram_rd_o      = |fill_grant_o;
  assign ram_rd_slot_o = rec_i[index_of(fill_grant_o)].slot;

  always_ff @(posedge clk_i) begin
    if (ram_rd_o) begin
      write_poison_q <= slot_poison_i;
    end
  end

  assign line_wr_valid_o = |write_busy;
  always_comb begin
    line_wr_o        = '0;
    line_wr_o.set    = set_i[write_index];
    line_wr_o.way    = victim_i[write_index].way;
    line_wr_o.addr   = rec_i[write_index].addr;
    line_wr_o.data   = ram_rd_data_i;
    line_wr_o.poison = write_poison_q;
  end

  // ===========================================================================
  // Line state updates
  // ===========================================================================

  // The install skips cycles with a commit or abort flash, so that the line
  // leaves in the state the flash gives it
  logic [Contexts-1:0] commit_ready;
  logic [Contexts-1:0] update_want;
  logic [Contexts-1:0] update_grant;
  logic                flash_any;

  assign flash_any = flash_i.commit != '0 || flash_i.rollback != '0;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      commit_ready[c] = state_i[c] == I_COMMIT && !set_locked(set_i[c], snp_set_lock_i) &&
          !need_late_wb_i[c] && !flash_any;
      update_want[c] = commit_ready[c] || state_i[c] == I_SET_WRITE || (state_i[c] == I_UPGRADE && settle_i[c] == '0);
    end
  end

  assign update_grant = pick(update_want, older_i);
  assign update_index_o = index_of(update_grant);


  // The victim buffer entry is set at the edge that clears the L1 line
  assign vb_insert_valid_o = |(update_grant & commit_ready & need_vb_i);

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      fire_o[c] = update_grant[c] && commit_ready[c] && (!need_vb_i[c] || vb_insert_ready_i);
      set_write_fire_o[c] = update_grant[c] && state_i[c] == I_SET_WRITE;
      upgrade_fire_o[c] = update_grant[c] && state_i[c] == I_UPGRADE && settle_i[c] == '0;
      install_done_o[c]   = (fire_o[c] && !is_flush[c] && rec_i[c].kind != INSTALL_VB) ||
                          set_write_fire_o[c] || upgrade_fire_o[c];
    end
  end

  always_comb begin
    vb_insert_o        = '0;
    vb_insert_o.owner  = victim_owner_i[update_index_o];
    vb_insert_o.addr   = victim_i[update_index_o].addr;
    vb_insert_o.data   = hold_data_i;
    vb_insert_o.poison = hold_poison_i;
  end

  // Signature insert of the read set that leaves
  assign sig_insert_valid_o  = |fire_o && victim_valid_i[update_index_o] && |readers_left_i[update_index_o];
  assign sig_insert_o.thread = readers_left_i[update_index_o];
  assign sig_insert_o.addr = victim_i[update_index_o].addr;

  assign evict_o = |fire_o && victim_valid_i[update_index_o];
  assign evict_addr_o = victim_i[update_index_o].addr;

  // R bits for current, undoomed transactions of the targets
  logic     [Threads-1:0] install_readers;
  logic                   owner_write;
  // The update reads a few fields of the record
  // verilator lint_off UNUSEDSIGNAL
  install_t               upd_rec;
  // verilator lint_on UNUSEDSIGNAL

  assign upd_rec = rec_i[update_index_o];

  always_comb begin
    install_readers = '0;
    for (int unsigned t = 0; t < Targets; t++) begin
      thread_t thread;
      thread = target_i[entry_t'(update_index_o)][t].thread;
      if (update_index_o < context_t'(Installs) && target_valid_i[entry_t'(update_index_o)][t] &&
          target_i[entry_t'(update_index_o)][t].tracked &&
          target_i[entry_t'(update_index_o)][t].seq == thread_state_i[thread].seq &&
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
    update_o.set    = set_i[update_index_o];
    update_o.way    = victim_i[update_index_o].way;
    update_o.addr   = upd_rec.addr;
    update_o.thread = upd_rec.owner;
    if (fire_o[update_index_o] && is_flush[update_index_o]) begin
      update_valid_o = 1'b1;
      update_o.kind  = UPD_INVALIDATE;
      update_o.addr  = victim_i[update_index_o].addr;
    end else if (fire_o[update_index_o]) begin
      update_valid_o = 1'b1;
      update_o.kind = UPD_INSTALL;
      // A swap-back holds data that memory lacks, committed or not, so it is
      // installed dirty and never shows a clean exclusive word to an upset
      update_o.excl = upd_rec.excl || upd_rec.kind == INSTALL_VB;
      update_o.dirty = upd_rec.kind == INSTALL_VB;
      update_o.rd = upd_rec.kind == INSTALL_VB ? '0 : install_readers;
      update_o.wr    = (upd_rec.kind == INSTALL_VB && owner_write) ?
                       (Threads'(1) << upd_rec.owner) : '0;
    end else if (set_write_fire_o[update_index_o]) begin
      // A swap-back whose owner aborted meanwhile holds speculative data. It
      // stays locked from its install until this invalidate.
      update_valid_o = 1'b1;
      update_o.kind  = (rolled_i[entry_t'(update_index_o)] || flash_i.rollback[upd_rec.owner]) ?
                       UPD_INVALIDATE : UPD_SET_WRITE;
      update_o.wr = owner_write ? (Threads'(1) << upd_rec.owner) : '0;
    end else if (upgrade_fire_o[update_index_o]) begin
      // An invalidate from another port in this same cycle is not checked
      // here, which keeps the pipes' lookups off the install write. The line
      // state array lets that invalidate win over the UPGRADE.
      update_valid_o = !upd_rec.lost;
      update_o.kind  = UPD_UPGRADE;
      update_o.way   = upd_rec.way;
      update_o.excl  = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_busy));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
