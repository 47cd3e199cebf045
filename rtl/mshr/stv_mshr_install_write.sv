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
    output logic           [ContextBits-1:0]               offer_index_o,
    output logic           [   Contexts-1:0]               vb_hold_o,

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
    input  line_mask_t      slot_poison_i,
    output logic            line_wr_valid_o,
    output line_write_req_t line_wr_o,
    input  logic            line_wr_done_i,

    // Line state, signatures and victim buffer
    output logic                           update_valid_o,
    output line_update_t                   update_o,
    output logic                           evict_o,
    output line_addr_t                     evict_addr_o,
    output logic                           sig_insert_valid_o,
    output sig_insert_t                    sig_insert_o,
    output logic                           vb_insert_valid_o,
    output vb_insert_t                     vb_insert_o,
    input  logic                           vb_insert_ready_i,
    input  logic         [UpdatePorts-1:0] update_all_valid_i,
    input  line_update_t [UpdatePorts-1:0] update_all_i,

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
  // line write takes it. The next fill is read once no line write is offered,
  // which costs nothing because the write engine is never ready in the cycle
  // after it takes a line. A clean victim asks for it from its
  // decision cycle. The line data joins the request in stv_mshr, straight
  // from the fill buffer.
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
  assign write_free    = !(|write_busy);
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
    line_wr_o.poison = write_poison_q;
  end

  // ===========================================================================
  // Line state updates
  // ===========================================================================

  // Every update, eviction, signature insert and victim buffer insert leaves
  // a flop. It is chosen one cycle ahead from the contexts, the snoop set
  // locks that cover the next cycle and the flashes of this cycle, and a
  // flash in the cycle it leaves is applied by its receivers. A line write
  // that finishes lets its update be chosen in the same cycle, so the update
  // leaves in the first cycle of I_COMMIT.
  typedef enum logic [1:0] {
    EV_INSTALL   = 2'd0,
    EV_SET_WRITE = 2'd1,
    EV_UPGRADE   = 2'd2
  } event_e;

  logic                        event_q;
  event_e                      event_kind_q;
  context_t                    event_index_q;
  logic                        update_valid_q;
  line_update_t                update_q;
  logic                        evict_q;
  line_addr_t                  evict_addr_q;
  logic                        sig_valid_q;
  sig_insert_t                 sig_q;
  logic                        offer_q;
  context_t                    offer_index_q;
  thread_t                     offer_owner_q;
  line_addr_t                  offer_addr_q;
  logic         [Contexts-1:0] taken_q;

  logic                        flash_any;
  logic         [Contexts-1:0] presenting;
  logic         [Contexts-1:0] offering;
  logic         [Contexts-1:0] taken_now;
  logic         [Contexts-1:0] commit_stage;
  logic         [Contexts-1:0] commit_ok;
  logic         [Contexts-1:0] want_offer;
  logic         [Contexts-1:0] want_install;
  logic         [Contexts-1:0] want_set_write;
  logic         [Contexts-1:0] want_upgrade;
  logic         [Contexts-1:0] want_port;
  logic         [Contexts-1:0] want_taken;
  logic         [Contexts-1:0] grant;
  logic         [Contexts-1:0] offer_grant;
  context_t                    grant_index;
  context_t                    offer_index;

  assign flash_any = flash_i.commit != '0 || flash_i.rollback != '0;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      presenting[c] = event_q && event_index_q == context_t'(c);
      offering[c] = offer_q && offer_index_q == context_t'(c);
      taken_now[c] = offering[c] && vb_insert_ready_i;
      commit_stage[c] = (state_i[c] == I_COMMIT && !presenting[c]) ||
                        (state_i[c] == I_WRITE_WAIT && line_wr_done_i);
      commit_ok[c] = commit_stage[c] && !taken_q[c] && !need_late_wb_i[c] && !flash_any &&
                     !set_locked(set_i[c], snp_set_lock_i);

      // A written victim is offered to the victim buffer first. Its line
      // stays locked and valid until the update after the insert is taken.
      want_offer[c] = commit_ok[c] && need_vb_i[c] && !taken_now[c];
      want_taken[c] = (taken_q[c] || taken_now[c]) && !set_locked(set_i[c], snp_set_lock_i);
      want_install[c] = (commit_ok[c] && !need_vb_i[c]) || want_taken[c];

      // The SET_WRITE of a swap-back is chosen while its install leaves
      want_set_write[c] = !is_flush[c] && rec_i[c].kind == INSTALL_VB &&
          ((state_i[c] == I_COMMIT && presenting[c] && event_kind_q == EV_INSTALL) ||
           (state_i[c] == I_SET_WRITE && !presenting[c]));
      want_upgrade[c] = state_i[c] == I_UPGRADE && settle_i[c] <= 2'd1 && !presenting[c];
      want_port[c] = want_install[c] || want_set_write[c] || want_upgrade[c];
    end
  end

  // An install whose victim the victim buffer took goes first, so that the
  // line leaves the L1 soon after
  assign grant       = (|want_taken) ? pick(want_taken, older_i) : pick(want_port, older_i);
  assign grant_index = index_of(grant);
  assign offer_grant = pick(want_offer, older_i);
  assign offer_index = index_of(offer_grant);

  // R bits for current, undoomed transactions of the targets
  logic     [Threads-1:0] install_readers;
  logic                   owner_write;
  logic                   upgrade_lost;
  // The update reads a few fields of the record
  // verilator lint_off UNUSEDSIGNAL
  install_t               grant_rec;
  // verilator lint_on UNUSEDSIGNAL

  assign grant_rec = rec_i[grant_index];

  always_comb begin
    install_readers = '0;
    for (int unsigned t = 0; t < Targets; t++) begin
      thread_t thread;
      thread = target_i[entry_t'(grant_index)][t].thread;
      if (grant_index < context_t'(Installs) && target_valid_i[entry_t'(grant_index)][t] &&
          target_i[entry_t'(grant_index)][t].tracked &&
          target_i[entry_t'(grant_index)][t].seq == thread_state_i[thread].seq &&
          thread_state_i[thread].active && !thread_state_i[thread].doomed &&
          !flash_i.commit[thread] && !flash_i.rollback[thread]) begin
        install_readers[thread] = 1'b1;
      end
    end
  end

  assign owner_write = grant_rec.owner_write && !flash_i.commit[grant_rec.owner] &&
                       !flash_i.rollback[grant_rec.owner];

  // An upgrade chosen a cycle before it leaves also counts the drops of this
  // cycle, as it would if it were chosen in its own cycle
  assign upgrade_lost = grant_rec.lost || (evict_q && evict_addr_q == grant_rec.addr) ||
                        line_dropped(
      grant_rec.addr, update_all_valid_i, update_all_i
  );

  event_e       grant_kind;
  line_update_t update_next;
  logic         update_valid_next;

  always_comb begin
    grant_kind = want_install[grant_index] ? EV_INSTALL :
                 want_set_write[grant_index] ? EV_SET_WRITE : EV_UPGRADE;

    update_valid_next = 1'b0;
    update_next = '0;
    update_next.set = set_i[grant_index];
    update_next.way = victim_i[grant_index].way;
    update_next.addr = grant_rec.addr;
    update_next.thread = grant_rec.owner;
    unique case (grant_kind)
      EV_INSTALL: begin
        update_valid_next = 1'b1;
        if (is_flush[grant_index]) begin
          update_next.kind = UPD_INVALIDATE;
          update_next.addr = victim_i[grant_index].addr;
        end else begin
          update_next.kind = UPD_INSTALL;
          // A swap-back holds data that memory lacks, committed or not, so it
          // is installed dirty and never shows a clean exclusive word to an
          // upset
          update_next.excl = grant_rec.excl || grant_rec.kind == INSTALL_VB;
          update_next.dirty = grant_rec.kind == INSTALL_VB;
          update_next.rd = grant_rec.kind == INSTALL_VB ? '0 : install_readers;
          update_next.wr = (grant_rec.kind == INSTALL_VB && owner_write) ?
                           (Threads'(1) << grant_rec.owner) : '0;
        end
      end
      EV_SET_WRITE: begin
        // A swap-back whose owner aborted meanwhile holds speculative data.
        // It stays locked from its install until this invalidate.
        update_valid_next = 1'b1;
        update_next.kind  = (rolled_i[entry_t'(grant_index)] ||
                             flash_i.rollback[grant_rec.owner]) ? UPD_INVALIDATE : UPD_SET_WRITE;
        update_next.wr = owner_write ? (Threads'(1) << grant_rec.owner) : '0;
      end
      default: begin
        // An invalidate from another port in the cycle the UPGRADE leaves is
        // not checked, which keeps the pipes' lookups off the install write.
        // The line state array lets that invalidate win over the UPGRADE.
        update_valid_next = !upgrade_lost;
        update_next.kind  = UPD_UPGRADE;
        update_next.way   = grant_rec.way;
        update_next.excl  = 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q        <= 1'b0;
      event_kind_q   <= EV_INSTALL;
      event_index_q  <= '0;
      update_valid_q <= 1'b0;
      update_q       <= '0;
      evict_q        <= 1'b0;
      evict_addr_q   <= '0;
      sig_valid_q    <= 1'b0;
      sig_q          <= '0;
      offer_q        <= 1'b0;
      offer_index_q  <= '0;
      offer_owner_q  <= '0;
      offer_addr_q   <= '0;
      taken_q        <= '0;
    end else begin
      event_q <= |grant;
      event_kind_q <= grant_kind;
      event_index_q <= grant_index;
      update_valid_q <= |grant && update_valid_next;
      update_q <= update_next;

      // The victim leaves with its install
      evict_q <= |grant && grant_kind == EV_INSTALL && victim_valid_i[grant_index];
      evict_addr_q <= victim_i[grant_index].addr;
      sig_valid_q    <= |grant && grant_kind == EV_INSTALL && victim_valid_i[grant_index] &&
                        |readers_left_i[grant_index];
      sig_q.thread <= readers_left_i[grant_index];
      sig_q.addr <= victim_i[grant_index].addr;

      offer_q <= |offer_grant;
      offer_index_q <= offer_index;
      offer_owner_q <= victim_owner_i[offer_index];
      offer_addr_q <= victim_i[offer_index].addr;
      taken_q <= (taken_q | taken_now) & ~grant;
    end
  end

  assign update_index_o = event_index_q;
  assign offer_index_o  = offer_index_q;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      fire_o[c] = presenting[c] && event_kind_q == EV_INSTALL;
      set_write_fire_o[c] = presenting[c] && event_kind_q == EV_SET_WRITE;
      upgrade_fire_o[c] = presenting[c] && event_kind_q == EV_UPGRADE;
      install_done_o[c]   = (fire_o[c] && !is_flush[c] && rec_i[c].kind != INSTALL_VB) ||
                            set_write_fire_o[c] || upgrade_fire_o[c];
      vb_hold_o[c] = offering[c] || taken_q[c];
    end
  end

  assign update_valid_o     = update_valid_q;
  assign update_o           = update_q;
  assign evict_o            = evict_q;
  assign evict_addr_o       = evict_addr_q;
  assign sig_insert_valid_o = sig_valid_q;
  assign sig_insert_o       = sig_q;

  assign vb_insert_valid_o  = offer_q;
  assign vb_insert_o.owner  = offer_owner_q;
  assign vb_insert_o.addr   = offer_addr_q;
  assign vb_insert_o.data   = hold_data_i;
  assign vb_insert_o.poison = hold_poison_i;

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
