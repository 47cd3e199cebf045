// =============================================================================
// formal_mshr.sv : MSHR file at the formal size with free inputs
// =============================================================================

module formal_mshr
  import stv_pkg::*;
  import stv_mshr_pkg::*;
#(
    localparam stv_cfg_t Cfg = StvFormalCfg,
    localparam int unsigned Installs = Cfg.InstallEntries,
    localparam int unsigned Targets = Cfg.MshrTargets,
    localparam int unsigned InstallIndexBits = (Installs > 1) ? $clog2(Installs) : 1
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic          [            2:0]              miss_valid_i,
    input  miss_req_t     [            2:0]              miss_i,
    input  way_t                                         st_way_i,
    input  logic          [            2:0]              vb_committed_i,
    input  logic          [   Installs-1:0]              inst_valid_i,
    input  logic          [   Installs-1:0]              inst_open_i,
    input  line_addr_t    [   Installs-1:0]              inst_addr_i,
    input  logic          [   Installs-1:0][Targets-1:0] inst_target_valid_i,
    input  logic                                         move_ready_i,
    input  slot_t                                        move_spare_slot_i,
    input  logic                                         back_valid_i,
    input  install_t                                     back_i,
    input  logic          [    Targets-1:0]              back_target_valid_i,
    input  target_t       [    Targets-1:0]              back_target_i,
    input  logic                                         back_store_i,
    input  logic          [   Installs-1:0]              release_i,
    input  fab_id_t       [   Installs-1:0]              release_id_i,
    input  logic                                         keep_done_i,
    input  fab_id_t                                      keep_done_id_i,
    input  way_t                                         keep_done_way_i,
    input  logic                                         evict_i,
    input  line_addr_t                                   evict_addr_i,
    input  logic          [UpdatePorts-1:0]              update_all_valid_i,
    input  line_update_t  [UpdatePorts-1:0]              update_all_i,
    input  logic                                         vb_install_busy_i,
    input  logic          [SearchPorts-1:0]              search_hit_i,
    input  logic          [SearchPorts-1:0][Threads-1:0] search_owner_i,
    input  logic                                         wb_offer_valid_i,
    input  line_addr_t                                   wb_offer_addr_i,
    input  logic                                         vb_insert_valid_i,
    input  line_addr_t                                   vb_insert_addr_i,
    input  thread_t                                      vb_insert_owner_i,
    input  logic                                         vb_insert_ready_i,
    input  logic                                         fab_req_ready_i,
    input  logic                                         ack_valid_i,
    input  fab_req_t                                     ack_i,
    input  logic                                         fab_rsp_valid_i,
    input  fab_rsp_t                                     fab_rsp_i,
    input  logic                                         fab_rdat_valid_i,
    input  fab_rdat_t                                    fab_rdat_i,
    input  logic                                         fab_fatal_valid_i,
    input  fab_id_t                                      fab_fatal_id_i,
    input  logic          [  Cfg.Mshrs-1:0]              id_busy_i,
    input  logic                                         vb_read_ready_i,
    input  logic                                         vb_read_rsp_valid_i,
    input  thread_state_t [    Threads-1:0]              thread_state_i,
    input  flash_t                                       flash_i,
    output logic          [            2:0]              miss_accept_o
);

  // The proof starts in reset. This wrapper is never synthesized, so its
  // one flop may take an initial value.
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // MSHR states of the file
  localparam logic [3:0] MshrKeep = 4'd10;
  localparam logic [3:0] MshrMoved = 4'd11;

  // A fill handed over keeps its MSHR while its open install entry holds the
  // line, and only such a fill comes back, never in a cycle with a hand-over
  always_comb begin
    if (started && rst_ni) begin
      for (int unsigned m = 0; m < Cfg.Mshrs; m++) begin
        if (u_file.state_q[m] == MshrMoved) begin
          assume (inst_valid_i[0] && inst_open_i[0] && inst_addr_i[0] == u_file.addr_q[m]);
        end
      end
      if (back_valid_i) begin
        assume (u_file.state_q[int'(back_i.id)%Cfg.Mshrs] inside {MshrKeep, MshrMoved});
        assume (int'(back_i.id) < Cfg.Mshrs);
        assume (!move_ready_i);
      end
    end
  end

  // Outputs that the property does not need
  // verilator lint_off UNUSEDSIGNAL
  logic       [          2:0]                       inst_join;
  logic       [          2:0][InstallIndexBits-1:0] inst_join_index;
  target_t    [          2:0]                       join_target;
  logic                                             move_valid;
  logic                                             move_wait;
  install_t                                         move;
  logic       [  Targets-1:0]                       move_target_valid;
  target_t    [  Targets-1:0]                       move_target;
  line_addr_t                                       search_poll_addr;
  logic                                             fab_req_valid;
  fab_req_t                                         fab_req;
  slot_t      [Cfg.Mshrs-1:0]                       fill_slot;
  logic                                             vb_read_valid;
  line_addr_t                                       vb_read_addr;
  logic                                             vb_hold_write;
  slot_t                                            vb_hold_slot;
  line_lock_t                                       vb_lock;
  logic                                             store_retry;
  // verilator lint_on UNUSEDSIGNAL

  stv_mshr_file #(
      .Cfg(Cfg)
  ) u_file (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .miss_valid_i       (miss_valid_i),
      .miss_i             (miss_i),
      .miss_accept_o      (miss_accept_o),
      .store_retry_o      (store_retry),
      .st_way_i           (st_way_i),
      .vb_committed_i     (vb_committed_i),
      .inst_valid_i       (inst_valid_i),
      .inst_open_i        (inst_open_i),
      .inst_addr_i        (inst_addr_i),
      .inst_target_valid_i(inst_target_valid_i),
      .inst_join_o        (inst_join),
      .inst_join_index_o  (inst_join_index),
      .join_target_o      (join_target),
      .move_ready_i       (move_ready_i),
      .move_spare_slot_i  (move_spare_slot_i),
      .move_valid_o       (move_valid),
      .move_o             (move),
      .move_target_valid_o(move_target_valid),
      .move_target_o      (move_target),
      .move_wait_o        (move_wait),
      .back_valid_i       (back_valid_i),
      .back_i             (back_i),
      .back_target_valid_i(back_target_valid_i),
      .back_target_i      (back_target_i),
      .back_store_i       (back_store_i),
      .release_i          (release_i),
      .release_id_i       (release_id_i),
      .keep_done_i        (keep_done_i),
      .keep_done_id_i     (keep_done_id_i),
      .keep_done_way_i    (keep_done_way_i),
      .evict_i            (evict_i),
      .evict_addr_i       (evict_addr_i),
      .update_all_valid_i (update_all_valid_i),
      .update_all_i       (update_all_i),
      .vb_install_busy_i  (vb_install_busy_i),
      .search_poll_addr_o (search_poll_addr),
      .search_hit_i       (search_hit_i),
      .search_owner_i     (search_owner_i),
      .wb_offer_valid_i   (wb_offer_valid_i),
      .wb_offer_addr_i    (wb_offer_addr_i),
      .vb_insert_valid_i  (vb_insert_valid_i),
      .vb_insert_addr_i   (vb_insert_addr_i),
      .vb_insert_owner_i  (vb_insert_owner_i),
      .vb_insert_ready_i  (vb_insert_ready_i),
      .fab_req_valid_o    (fab_req_valid),
      .fab_req_o          (fab_req),
      .fab_req_ready_i    (fab_req_ready_i),
      .ack_valid_i        (ack_valid_i),
      .ack_i              (ack_i),
      .fab_rsp_valid_i    (fab_rsp_valid_i),
      .fab_rsp_i          (fab_rsp_i),
      .fab_rdat_valid_i   (fab_rdat_valid_i),
      .fab_rdat_i         (fab_rdat_i),
      .fab_fatal_valid_i  (fab_fatal_valid_i),
      .fab_fatal_id_i     (fab_fatal_id_i),
      .id_busy_i          (id_busy_i),
      .fill_slot_o        (fill_slot),
      .vb_read_valid_o    (vb_read_valid),
      .vb_read_addr_o     (vb_read_addr),
      .vb_read_owner_o    (),
      .vb_read_ready_i    (vb_read_ready_i),
      .vb_read_rsp_valid_i(vb_read_rsp_valid_i),
      .vb_hold_write_o    (vb_hold_write),
      .vb_hold_slot_o     (vb_hold_slot),
      .vb_lock_o          (vb_lock),
      .thread_state_i     (thread_state_i),
      .flash_i            (flash_i)
  );

endmodule
