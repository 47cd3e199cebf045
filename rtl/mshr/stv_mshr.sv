// =============================================================================
// stv_mshr.sv : Miss handling, fill install and eviction
// =============================================================================

module stv_mshr
  import stv_pkg::*;
  import stv_mshr_pkg::*;
#(
    parameter stv_cfg_t Cfg        = StvDefaultCfg,
    parameter type      miss_req_t = stv_pkg::miss_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Misses from the pipes (LD0, LD1, ST)
    input  logic           [2:0] miss_valid_i,
    input  miss_req_t      [2:0] miss_i,
    output logic           [2:0] miss_accept_o,
    // Lookup results of LD0, LD1 and ST, of which only the way and the
    // committed flag are read
    // verilator lint_off UNUSEDSIGNAL
    input  lookup_rsp_t    [2:0] lookup_rsp_i,
    input  vb_lookup_rsp_t [2:0] vb_lookup_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    // Filled load targets issued again, parked stores woken
    output logic       [1:0] wake_valid_o,
    output load_wake_t [1:0] wake_o,
    input  logic       [1:0] wake_ready_i,
    output logic             store_wake_o,
    output logic             line_wake_valid_o,
    output line_addr_t       line_wake_addr_o,

    // Clean copy before speculation
    input  logic                           copy_valid_i,
    input  copy_req_t                      copy_i,
    output logic                           copy_ready_o,
    input  logic                           copy_live_i,
    output logic                           copy_done_o,
    input  copy_keep_t [CopyKeepSlots-1:0] copy_keep_i,

    // Interlocks
    output line_lock_t [LockSlots-1:0] lock_o,
    input  set_lock_t  [LockSlots-1:0] snp_set_lock_i,

    // Victim choice and line state
    output logic                           victim_valid_o,
    output victim_req_t                    victim_o,
    input  logic                           victim_ready_i,
    input  logic                           victim_rsp_valid_i,
    input  victim_rsp_t                    victim_rsp_i,
    input  logic                           flush_valid_i,
    input  set_t                           flush_set_i,
    input  way_t                           flush_way_i,
    output logic                           update_valid_o,
    output line_update_t                   update_o,
    input  logic         [UpdatePorts-1:0] update_all_valid_i,
    input  line_update_t [UpdatePorts-1:0] update_all_i,

    // Data array
    output logic            line_rd_valid_o,
    output line_read_req_t  line_rd_o,
    input  logic            line_rd_ready_i,
    input  logic            line_rd_rsp_valid_i,
    input  line_read_rsp_t  line_rd_rsp_i,
    output logic            line_wr_valid_o,
    output line_write_req_t line_wr_o,
    input  logic            line_wr_ready_i,
    input  logic            line_wr_done_i,

    // Writeback buffer
    output logic                                      wb_alloc_valid_o,
    output wb_alloc_t                                 wb_alloc_o,
    input  logic                                      wb_alloc_ready_i,
    output line_addr_t                                search_poll_addr_o,
    input  logic       [SearchPorts-1:0]              search_hit_i,
    input  logic       [SearchPorts-1:0][Threads-1:0] search_owner_i,

    // Signatures and victim buffer
    output logic           sig_insert_valid_o,
    output sig_insert_t    sig_insert_o,
    output logic           vb_insert_valid_o,
    output vb_insert_t     vb_insert_o,
    input  logic           vb_insert_ready_i,
    output logic           vb_read_valid_o,
    output line_addr_t     vb_read_addr_o,
    output thread_t        vb_read_owner_o,
    input  logic           vb_read_ready_i,
    input  logic           vb_read_rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  line_read_rsp_t vb_read_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    // Fabric
    output logic                     fab_req_valid_o,
    output fab_req_t                 fab_req_o,
    input  logic                     fab_req_ready_i,
    input  logic                     fab_rsp_valid_i,
    input  fab_rsp_t                 fab_rsp_i,
    input  logic                     fab_rdat_valid_i,
    input  fab_rdat_t                fab_rdat_i,
    input  logic                     fab_fatal_valid_i,
    input  fab_id_t                  fab_fatal_id_i,
    // Only the MSHR ids are read
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [FabIdToken:0] fab_id_busy_i,
    // verilator lint_on UNUSEDSIGNAL

    // Transactional state
    input  thread_state_t [Threads-1:0] thread_state_i,
    input  flash_t                      flash_i,
    output logic                        abort_valid_o,
    output abort_req_t                  abort_o
);


  localparam int unsigned Installs = Cfg.InstallEntries;
  localparam int unsigned Targets = Cfg.MshrTargets;
  localparam int unsigned Slots = Cfg.Mshrs + Installs;
  localparam int unsigned SlotIndexBits = $clog2(Slots);
  localparam int unsigned InstallIndexBits = (Installs > 1) ? $clog2(Installs) : 1;
  localparam int unsigned HalfWords = LineWords / 2;

  if (Slots > 2 ** SlotBits) begin : gen_slots_error
    $error("stv_mshr: more fill buffer slots than slot_t holds");
  end

  if (Installs > 2 || LockSlotScrub < 4) begin : gen_lock_error
    $error("stv_mshr: one lock slot per install entry is needed");
  end

  // ===========================================================================
  // Lookup results of the pipes, one cycle before their misses
  // ===========================================================================

  // A miss is presented one cycle after its lookup response, so the hit way
  // of a store to a shared line and the committed flag of a victim-buffer
  // hit are taken from that response.
  way_t       st_way_q;
  logic [2:0] vb_committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_way_q       <= '0;
      vb_committed_q <= '0;
    end else begin
      st_way_q <= lookup_rsp_i[2].way;
      for (int unsigned p = 0; p < 3; p++) begin
        vb_committed_q[p] <= vb_lookup_rsp_i[p].committed;
      end
    end
  end

  // ===========================================================================
  // MSHRs
  // ===========================================================================

  logic       [ Installs-1:0]                       inst_valid;
  logic       [ Installs-1:0]                       inst_open;
  line_addr_t [ Installs-1:0]                       inst_addr;
  logic       [ Installs-1:0][         Targets-1:0] inst_target_valid;
  logic       [          2:0]                       inst_join;
  logic       [          2:0][InstallIndexBits-1:0] inst_join_index;
  target_t    [          2:0]                       join_target;
  logic       [          2:0]                       join_store;
  logic                                             move_ready;
  slot_t                                            move_spare_slot;
  logic                                             move_valid;
  install_t                                         move;
  logic       [  Targets-1:0]                       move_target_valid;
  target_t    [  Targets-1:0]                       move_target;
  logic                                             move_wait;
  logic                                             back_valid;
  install_t                                         back;
  logic       [  Targets-1:0]                       back_target_valid;
  target_t    [  Targets-1:0]                       back_target;
  logic                                             back_store;
  logic       [ Installs-1:0]                       fill_release;
  fab_id_t    [ Installs-1:0]                       fill_release_id;
  logic                                             keep_done;
  fab_id_t                                          keep_done_id;
  way_t                                             keep_done_way;
  logic                                             evict;
  line_addr_t                                       evict_addr;
  logic                                             vb_install_busy;
  logic                                             ack_valid;
  fab_req_t                                         ack;
  logic                                             ack_ready;
  slot_t                                            rdat_slot;
  slot_t      [Cfg.Mshrs-1:0]                       fill_slot;
  logic                                             vb_hold_load;
  logic                                             vb_hold_write;
  slot_t                                            vb_hold_slot;
  line_lock_t                                       file_vb_lock;
  line_lock_t                                       install_vb_lock;
  line_lock_t [ Installs-1:0]                       victim_lock;
  line_lock_t                                       copy_lock;
  way_t                                             copy_lock_way;
  line_lock_t                                       copy_wait;
  logic                                             store_retry;

  stv_mshr_file #(
      .Cfg(Cfg)
  ) u_file (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .miss_valid_i       (miss_valid_i),
      .miss_i             (miss_i),
      .miss_accept_o      (miss_accept_o),
      .store_retry_o      (store_retry),
      .st_way_i           (st_way_q),
      .vb_committed_i     (vb_committed_q),
      .inst_valid_i       (inst_valid),
      .inst_open_i        (inst_open),
      .inst_addr_i        (inst_addr),
      .inst_target_valid_i(inst_target_valid),
      .inst_join_o        (inst_join),
      .inst_join_index_o  (inst_join_index),
      .join_target_o      (join_target),
      .join_store_o       (join_store),
      .move_ready_i       (move_ready),
      .move_spare_slot_i  (move_spare_slot),
      .move_valid_o       (move_valid),
      .move_o             (move),
      .move_target_valid_o(move_target_valid),
      .move_target_o      (move_target),
      .move_wait_o        (move_wait),
      .back_valid_i       (back_valid),
      .back_i             (back),
      .back_target_valid_i(back_target_valid),
      .back_target_i      (back_target),
      .back_store_i       (back_store),
      .release_i          (fill_release),
      .release_id_i       (fill_release_id),
      .keep_done_i        (keep_done),
      .keep_done_id_i     (keep_done_id),
      .keep_done_way_i    (keep_done_way),
      .evict_i            (evict),
      .evict_addr_i       (evict_addr),
      .update_all_valid_i (update_all_valid_i),
      .update_all_i       (update_all_i),
      .vb_install_busy_i  (vb_install_busy),
      .search_poll_addr_o (search_poll_addr_o),
      .search_hit_i       (search_hit_i),
      .search_owner_i     (search_owner_i),
      .wb_offer_valid_i   (wb_alloc_valid_o),
      .wb_offer_addr_i    (wb_alloc_o.addr),
      .vb_insert_valid_i  (vb_insert_valid_o),
      .vb_insert_addr_i   (vb_insert_o.addr),
      .vb_insert_owner_i  (vb_insert_o.owner),
      .vb_insert_ready_i  (vb_insert_ready_i),
      .fab_req_valid_o    (fab_req_valid_o),
      .fab_req_o          (fab_req_o),
      .fab_req_ready_i    (fab_req_ready_i),
      .ack_valid_i        (ack_valid),
      .ack_i              (ack),
      .fab_rsp_valid_i    (fab_rsp_valid_i),
      .fab_rsp_i          (fab_rsp_i),
      .fab_rdat_valid_i   (fab_rdat_valid_i),
      .fab_rdat_i         (fab_rdat_i),
      .fab_fatal_valid_i  (fab_fatal_valid_i),
      .fab_fatal_id_i     (fab_fatal_id_i),
      .id_busy_i          (fab_id_busy_i[FabIdMshrBase+:Cfg.Mshrs]),
      .fill_slot_o        (fill_slot),
      .vb_read_valid_o    (vb_read_valid_o),
      .vb_read_addr_o     (vb_read_addr_o),
      .vb_read_owner_o    (vb_read_owner_o),
      .vb_read_ready_i    (vb_read_ready_i),
      .vb_read_rsp_valid_i(vb_read_rsp_valid_i),
      .vb_hold_write_o    (vb_hold_write),
      .vb_hold_slot_o     (vb_hold_slot),
      .vb_lock_o          (file_vb_lock),
      .thread_state_i     (thread_state_i),
      .flash_i            (flash_i)
  );

  // The REQ register takes a completion acknowledgement whenever it is empty
  // or taken, and a data beat writes the fill slot of its MSHR. Both are
  // decided here from the file's flops and this cycle's fabric inputs.
  localparam int unsigned MshrIndexBits = (Cfg.Mshrs > 1) ? $clog2(Cfg.Mshrs) : 1;

  assign ack_ready = (!fab_req_valid_o || fab_req_ready_i) && ack_valid;
  assign rdat_slot = fill_slot[MshrIndexBits'(fab_rdat_i.id)];

  // The install record takes the line drops and rollbacks of the hand-over
  // cycle here, so that the file hands over from its flops and the line-state
  // updates and flashes of the cycle reach the install entry directly.
  install_t               move_record;
  target_t  [Targets-1:0] move_record_target;

  always_comb begin
    move_record = move;
    move_record.lost = move.lost || (evict && evict_addr == move.addr) ||
        line_dropped(move.addr, update_all_valid_i, update_all_i);
    move_record_target = move_target;
    for (int unsigned t = 0; t < Targets; t++) begin
      if (flash_i.rollback[move_target[t].thread]) begin
        move_record_target[t].tracked = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Fill and install buffer
  // ===========================================================================

  line_data_t                    vb_hold_data_q;
  line_mask_t                    vb_hold_poison_q;
  line_mask_t [       Slots-1:0] slot_poison_q;
  logic                          ram_rd;
  // Slot numbers are sized for the largest configuration
  // verilator lint_off UNUSEDSIGNAL
  slot_t                         ram_rd_slot;
  // verilator lint_on UNUSEDSIGNAL
  line_data_t                    ram_rd_data;
  line_data_t                    ram_wr_mask;

  // Registered fill write
  logic                          wr_q;
  logic                          wr_vb_q;
  logic       [             1:0] wr_half_q;
  // verilator lint_off UNUSEDSIGNAL
  slot_t                         wr_slot_q;
  // verilator lint_on UNUSEDSIGNAL
  logic       [ FabDataBits-1:0] wr_beat_q;
  logic       [FabBeatWords-1:0] wr_beat_poison_q;

  assign vb_hold_load = vb_read_rsp_valid_i;

  always_ff @(posedge clk_i) begin
    if (vb_hold_load) begin
      vb_hold_data_q   <= vb_read_rsp_i.data;
      vb_hold_poison_q <= vb_read_rsp_i.poison;
    end
  end

  // Beats and swap-back lines are written one cycle after they arrive, from
  // flops, so that the enable and mask of the 12 fill macros do not follow the
  // fabric decode in one cycle. The install reads a slot two or more cycles
  // after its hand-over, when the write is done. A data beat always writes,
  // and the swap-back line waits for a cycle without one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q      <= 1'b0;
      wr_vb_q   <= 1'b0;
      wr_half_q <= '0;
      wr_slot_q <= '0;
    end else begin
      wr_q    <= fab_rdat_valid_i || vb_hold_write;
      wr_vb_q <= !fab_rdat_valid_i;
      if (fab_rdat_valid_i) begin
        wr_half_q <= fab_rdat_i.beat ? 2'b10 : 2'b01;
        wr_slot_q <= rdat_slot;
      end else begin
        wr_half_q <= 2'b11;
        wr_slot_q <= vb_hold_slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fab_rdat_valid_i) begin
      wr_beat_q        <= fab_rdat_i.data;
      wr_beat_poison_q <= fab_rdat_i.poison;
    end
  end

  assign ram_wr_mask = {{FabDataBits{wr_half_q[1]}}, {FabDataBits{wr_half_q[0]}}};

  // Each fill tile registers its own copy of the write enable and slot
  stv_ram_1r1w #(
      .Depth        (Slots),
      .Width        (LineBits),
      .TileWriteRegs(1'b1)
  ) u_fill (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (ram_rd),
      .rd_addr_i(SlotIndexBits'(ram_rd_slot)),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (fab_rdat_valid_i || vb_hold_write),
      .wr_addr_i(SlotIndexBits'(fab_rdat_valid_i ? rdat_slot : vb_hold_slot)),
      .wr_data_i(wr_vb_q ? vb_hold_data_q : {wr_beat_q, wr_beat_q}),
      .wr_mask_i(ram_wr_mask)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_poison_q <= '0;
    end else if (wr_q && wr_vb_q) begin
      slot_poison_q[SlotIndexBits'(wr_slot_q)] <= vb_hold_poison_q;
    end else if (wr_q) begin
      if (wr_half_q[1]) begin
        slot_poison_q[SlotIndexBits'(wr_slot_q)][LineWords-1:HalfWords] <= wr_beat_poison_q;
      end else begin
        slot_poison_q[SlotIndexBits'(wr_slot_q)][HalfWords-1:0] <= wr_beat_poison_q;
      end
    end
  end

  // ===========================================================================
  // Install
  // ===========================================================================

  logic             install_rd_valid;
  line_read_req_t   install_rd;
  logic             install_rd_ready;
  logic             install_rd_rsp_valid;
  logic             install_wb_valid;
  wb_alloc_t        install_wb;
  logic             install_wb_ready;
  logic             install_update_valid;
  line_update_t     install_update;
  logic             install_store_wake;
  line_addr_t       install_store_line;
  line_write_head_t install_wr;

  // The line data comes straight from the fill buffer, whose output holds the
  // line until the write takes it
  assign line_wr_o.set    = install_wr.set;
  assign line_wr_o.way    = install_wr.way;
  assign line_wr_o.addr   = install_wr.addr;
  assign line_wr_o.data   = ram_rd_data;
  assign line_wr_o.poison = install_wr.poison;

  stv_mshr_install #(
      .Cfg(Cfg)
  ) u_install (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .inst_valid_o       (inst_valid),
      .inst_open_o        (inst_open),
      .inst_addr_o        (inst_addr),
      .inst_target_valid_o(inst_target_valid),
      .inst_join_i        (inst_join),
      .inst_join_index_i  (inst_join_index),
      .join_target_i      (join_target),
      .join_store_i       (join_store),
      .move_ready_o       (move_ready),
      .move_spare_slot_o  (move_spare_slot),
      .move_valid_i       (move_valid),
      .move_i             (move_record),
      .move_target_valid_i(move_target_valid),
      .move_target_i      (move_record_target),
      .keep_done_o        (keep_done),
      .keep_done_id_o     (keep_done_id),
      .keep_done_way_o    (keep_done_way),
      .evict_o            (evict),
      .evict_addr_o       (evict_addr),
      .move_wait_i        (move_wait),
      .back_valid_o       (back_valid),
      .back_o             (back),
      .back_target_valid_o(back_target_valid),
      .back_target_o      (back_target),
      .back_store_o       (back_store),
      .release_o          (fill_release),
      .release_id_o       (fill_release_id),
      .vb_busy_o          (vb_install_busy),
      .vb_lock_o          (install_vb_lock),
      .victim_lock_o      (victim_lock),
      .copy_lock_i        (copy_lock),
      .copy_lock_way_i    (copy_lock_way),
      .copy_wait_i        (copy_wait),
      .copy_wait_way_i    (copy_i.way),
      .copy_keep_i        (copy_keep_i),
      .snp_set_lock_i     (snp_set_lock_i),
      .ram_rd_o           (ram_rd),
      .ram_rd_slot_o      (ram_rd_slot),
      .slot_poison_i      (slot_poison_q[SlotIndexBits'(ram_rd_slot)]),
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
      .update_valid_o     (install_update_valid),
      .update_o           (install_update),
      .line_rd_valid_o    (install_rd_valid),
      .line_rd_o          (install_rd),
      .line_rd_ready_i    (install_rd_ready),
      .line_rd_rsp_valid_i(install_rd_rsp_valid),
      .line_rd_rsp_i      (line_rd_rsp_i),
      .line_wr_valid_o    (line_wr_valid_o),
      .line_wr_o          (install_wr),
      .line_wr_ready_i    (line_wr_ready_i),
      .line_wr_done_i     (line_wr_done_i),
      .wb_alloc_valid_o   (install_wb_valid),
      .wb_alloc_o         (install_wb),
      .wb_alloc_ready_i   (install_wb_ready),
      .sig_insert_valid_o (sig_insert_valid_o),
      .sig_insert_o       (sig_insert_o),
      .vb_insert_valid_o  (vb_insert_valid_o),
      .vb_insert_o        (vb_insert_o),
      .vb_insert_ready_i  (vb_insert_ready_i),
      .ack_valid_o        (ack_valid),
      .ack_o              (ack),
      .ack_ready_i        (ack_ready),
      .wake_valid_o       (wake_valid_o),
      .wake_o             (wake_o),
      .wake_ready_i       (wake_ready_i),
      .store_wake_o       (install_store_wake),
      .store_line_o       (install_store_line),
      .thread_state_i     (thread_state_i),
      .flash_i            (flash_i),
      .abort_valid_o      (abort_valid_o),
      .abort_o            (abort_o)
  );

  // ===========================================================================
  // Clean copy
  // ===========================================================================

  logic           copy_rd_valid;
  line_read_req_t copy_rd;
  logic           copy_rd_ready;
  logic           copy_rd_rsp_valid;
  logic           copy_wb_valid;
  wb_alloc_t      copy_wb;
  logic           copy_wb_ready;
  logic           clean_valid;
  line_update_t   clean;
  logic           copy_store_wake;
  logic           copy_allowed;

  assign copy_wait.valid = copy_valid_i;
  assign copy_wait.addr  = copy_i.addr;

  // A line that an install holds as its victim is not copied meanwhile
  always_comb begin
    copy_allowed = 1'b1;
    for (int unsigned e = 0; e < Installs; e++) begin
      if (victim_lock[e].valid && victim_lock[e].addr == copy_i.addr) begin
        copy_allowed = 1'b0;
      end
    end
  end

  // A waiting copy request names a set and way. An install into that way
  // replaces its line, so the request is then stale. A line marked for a
  // state-word error is treated the same, because it may leave only poisoned.
  logic copy_replaced;
  logic copy_flushed;
  logic copy_stale_q;

  assign copy_flushed = flush_valid_i && flush_set_i == copy_i.set && flush_way_i == copy_i.way;
  assign copy_replaced = copy_valid_i && (copy_flushed || (install_update_valid &&
                         install_update.kind == UPD_INSTALL &&
                         install_update.set == copy_i.set && install_update.way == copy_i.way));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_stale_q <= 1'b0;
    end else if (!copy_valid_i || copy_ready_o) begin
      copy_stale_q <= 1'b0;
    end else if (copy_replaced) begin
      copy_stale_q <= 1'b1;
    end
  end

  stv_mshr_copy u_copy (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .copy_valid_i       (copy_valid_i),
      .copy_i             (copy_i),
      .copy_allowed_i     (copy_allowed),
      .copy_stale_i       (copy_stale_q || copy_replaced),
      .copy_ready_o       (copy_ready_o),
      .copy_live_i        (copy_live_i),
      .copy_done_o        (copy_done_o),
      .lock_o             (copy_lock),
      .lock_way_o         (copy_lock_way),
      .snp_set_lock_i     (snp_set_lock_i),
      .flush_valid_i      (flush_valid_i),
      .flush_set_i        (flush_set_i),
      .flush_way_i        (flush_way_i),
      .rollback_i         (flash_i.rollback),
      .line_rd_valid_o    (copy_rd_valid),
      .line_rd_o          (copy_rd),
      .line_rd_ready_i    (copy_rd_ready),
      .line_rd_rsp_valid_i(copy_rd_rsp_valid),
      .line_rd_rsp_i      (line_rd_rsp_i),
      .wb_alloc_valid_o   (copy_wb_valid),
      .wb_alloc_o         (copy_wb),
      .wb_alloc_ready_i   (copy_wb_ready),
      .clean_valid_o      (clean_valid),
      .clean_o            (clean),
      .clean_ready_i      (!install_update_valid),
      .store_wake_o       (copy_store_wake)
  );

  // ===========================================================================
  // Shared ports
  // ===========================================================================

  // Line reads: a request once offered stays until taken, and the answer goes
  // to the side that asked.
  logic line_rd_offer_q;
  logic line_rd_copy_q;
  logic line_rd_busy_q;
  logic line_rd_for_copy_q;
  logic line_rd_copy;

  assign line_rd_copy = line_rd_offer_q ? line_rd_copy_q : !install_rd_valid;
  assign line_rd_valid_o = !line_rd_busy_q && (line_rd_copy ? copy_rd_valid : install_rd_valid);
  assign line_rd_o = line_rd_copy ? copy_rd : install_rd;
  assign install_rd_ready = line_rd_ready_i && line_rd_valid_o && !line_rd_copy;
  assign copy_rd_ready = line_rd_ready_i && line_rd_valid_o && line_rd_copy;
  assign install_rd_rsp_valid = line_rd_rsp_valid_i && !line_rd_for_copy_q;
  assign copy_rd_rsp_valid = line_rd_rsp_valid_i && line_rd_for_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_rd_offer_q    <= 1'b0;
      line_rd_copy_q     <= 1'b0;
      line_rd_busy_q     <= 1'b0;
      line_rd_for_copy_q <= 1'b0;
    end else begin
      line_rd_offer_q <= line_rd_valid_o && !line_rd_ready_i;
      line_rd_copy_q  <= line_rd_copy;
      if (line_rd_valid_o && line_rd_ready_i) begin
        line_rd_busy_q     <= 1'b1;
        line_rd_for_copy_q <= line_rd_copy;
      end else if (line_rd_rsp_valid_i) begin
        line_rd_busy_q <= 1'b0;
      end
    end
  end

  // Writeback allocation, held the same way
  logic wb_offer_q;
  logic wb_copy_q;
  logic wb_copy;

  assign wb_copy          = wb_offer_q ? wb_copy_q : !install_wb_valid;
  assign wb_alloc_valid_o = wb_copy ? copy_wb_valid : install_wb_valid;
  assign wb_alloc_o       = wb_copy ? copy_wb : install_wb;
  assign install_wb_ready = wb_alloc_ready_i && !wb_copy;
  assign copy_wb_ready    = wb_alloc_ready_i && wb_copy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_offer_q <= 1'b0;
      wb_copy_q  <= 1'b0;
    end else begin
      wb_offer_q <= wb_alloc_valid_o && !wb_alloc_ready_i;
      wb_copy_q  <= wb_copy;
    end
  end

  // Line state updates: the install has the port, the copy takes free cycles
  assign update_valid_o = install_update_valid || clean_valid;
  assign update_o       = install_update_valid ? install_update : clean;

  // Store wakes. An install entry's wake names its line and leaves its
  // flop directly. The others concern every store not parked on a miss of
  // its own.
  logic store_wake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_wake_q <= 1'b0;
    end else begin
      store_wake_q <= copy_store_wake;
    end
  end

  // The retry of a refused store leaves its own flop in the file
  assign store_wake_o      = store_wake_q || store_retry;
  assign line_wake_valid_o = install_store_wake;
  assign line_wake_addr_o  = install_store_line;

  // Interlocks. The second install takes slot 3.
  always_comb begin
    lock_o    = '0;
    lock_o[0] = victim_lock[0];
    lock_o[LockSlotCopy] = copy_lock;
    lock_o[2].valid = file_vb_lock.valid || install_vb_lock.valid;
    lock_o[2].addr = file_vb_lock.addr;
    if (Installs > 1) begin
      lock_o[3] = victim_lock[Installs-1];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Snoop set locks of the last cycle, which cover this one
  set_lock_t [LockSlots-1:0] snp_set_lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_set_lock_q <= '0;
    end else begin
      snp_set_lock_q <= snp_set_lock_i;
    end
  end

  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_fab_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_valid_o && !fab_req_ready_i |=> fab_req_valid_o && $stable(
      fab_req_o
  ));

  a_wb_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid_o && !wb_alloc_ready_i |=> wb_alloc_valid_o && $stable(
      wb_alloc_o
  ));

  a_line_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_rd_valid_o && !line_rd_ready_i |=> line_rd_valid_o && $stable(
      line_rd_o
  ));

  a_line_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_wr_valid_o && !line_wr_ready_i |=> line_wr_valid_o && $stable(
      line_wr_o
  ));

  a_line_rd_answered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_rd_rsp_valid_i |-> line_rd_busy_q);

  a_fill_written_before_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_rd && wr_q |-> SlotIndexBits'(ram_rd_slot) != SlotIndexBits'(wr_slot_q));

  a_one_swap_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(file_vb_lock.valid && install_vb_lock.valid));

  a_swap_back_lock_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_vb_lock.valid |-> install_vb_lock.addr == file_vb_lock.addr);

  a_copy_not_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(copy_lock.valid && victim_lock[0].valid && copy_lock.addr == victim_lock[0].addr));

  a_copy_not_victim_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(copy_lock.valid && victim_lock[Installs-1].valid &&
        copy_lock.addr == victim_lock[Installs-1].addr));

  // No victim request, install or clean in a set that a snoop held in the
  // previous cycle
  function automatic logic snoop_holds(set_t set);
    logic hit;
    hit = 1'b0;
    for (int unsigned slot = 0; slot < LockSlots; slot++) begin
      hit |= snp_set_lock_q[slot].valid && snp_set_lock_q[slot].set == set;
    end
    return hit;
  endfunction

  a_victim_outside_snoop_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_valid_o |-> !snoop_holds(
      victim_o.set
  ));

  a_update_outside_snoop_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o && update_o.kind inside {UPD_INSTALL, UPD_CLEAN} |-> !snoop_holds(
      update_o.set
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
