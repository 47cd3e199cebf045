// =============================================================================
// stv_mshr_file.sv : MSHR entries, allocation and fabric requests
// =============================================================================

module stv_mshr_file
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

    // Misses
    input  logic      [2:0] miss_valid_i,
    input  miss_req_t [2:0] miss_i,
    output logic      [2:0] miss_accept_o,
    output logic            store_retry_o,
    input  way_t            st_way_i,
    input  logic      [2:0] vb_committed_i,

    // Install entries seen by misses
    input  logic       [Installs-1:0]                       inst_valid_i,
    input  logic       [Installs-1:0]                       inst_open_i,
    input  line_addr_t [Installs-1:0]                       inst_addr_i,
    input  logic       [Installs-1:0][         Targets-1:0] inst_target_valid_i,
    output logic       [         2:0]                       inst_join_o,
    output logic       [         2:0][InstallIndexBits-1:0] inst_join_index_o,
    output target_t    [         2:0]                       join_target_o,
    output logic       [         2:0]                       join_store_o,

    // Hand-over to the install buffer
    input  logic                           move_ready_i,
    input  slot_t                          move_spare_slot_i,
    output logic                           move_valid_o,
    output install_t                       move_o,
    output logic         [    Targets-1:0] move_target_valid_o,
    output target_t      [    Targets-1:0] move_target_o,
    output logic                           move_wait_o,
    input  logic                           back_valid_i,
    // Only the id, slot, generation and grant fields come back
    // verilator lint_off UNUSEDSIGNAL
    input  install_t                       back_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [    Targets-1:0] back_target_valid_i,
    input  target_t      [    Targets-1:0] back_target_i,
    input  logic                           back_store_i,
    input  logic         [   Installs-1:0] release_i,
    // verilator lint_off UNUSEDSIGNAL
    input  fab_id_t      [   Installs-1:0] release_id_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           keep_done_i,
    // MSHR ids fit the low bits of the fabric id
    // verilator lint_off UNUSEDSIGNAL
    input  fab_id_t                        keep_done_id_i,
    // verilator lint_on UNUSEDSIGNAL
    input  way_t                           keep_done_way_i,
    input  logic                           evict_i,
    input  line_addr_t                     evict_addr_i,
    input  logic         [UpdatePorts-1:0] update_all_valid_i,
    input  line_update_t [UpdatePorts-1:0] update_all_i,
    input  logic                           vb_install_busy_i,

    // Writeback and committed victim-buffer searches
    output line_addr_t                                search_poll_addr_o,
    input  logic       [SearchPorts-1:0]              search_hit_i,
    input  logic       [SearchPorts-1:0][Threads-1:0] search_owner_i,
    input  logic                                      wb_offer_valid_i,
    input  line_addr_t                                wb_offer_addr_i,
    input  logic                                      vb_insert_valid_i,
    input  line_addr_t                                vb_insert_addr_i,
    input  thread_t                                   vb_insert_owner_i,
    input  logic                                      vb_insert_ready_i,

    // Fabric
    output logic                      fab_req_valid_o,
    output fab_req_t                  fab_req_o,
    input  logic                      fab_req_ready_i,
    input  logic                      ack_valid_i,
    input  fab_req_t                  ack_i,
    input  logic                      fab_rsp_valid_i,
    input  fab_rsp_t                  fab_rsp_i,
    input  logic                      fab_rdat_valid_i,
    // Beat data goes straight to the fill buffer
    // verilator lint_off UNUSEDSIGNAL
    input  fab_rdat_t                 fab_rdat_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      fab_fatal_valid_i,
    input  fab_id_t                   fab_fatal_id_i,
    input  logic      [Cfg.Mshrs-1:0] id_busy_i,
    output slot_t     [Cfg.Mshrs-1:0] fill_slot_o,

    // Victim buffer swap-back
    output logic       vb_read_valid_o,
    output line_addr_t vb_read_addr_o,
    output thread_t    vb_read_owner_o,
    input  logic       vb_read_ready_i,
    input  logic       vb_read_rsp_valid_i,
    output logic       vb_hold_write_o,
    output slot_t      vb_hold_slot_o,
    output line_lock_t vb_lock_o,

    // Transactional state
    input thread_state_t [Threads-1:0] thread_state_i,
    input flash_t                      flash_i
);

  localparam int unsigned Mshrs = Cfg.Mshrs;
  localparam int unsigned IndexBits = (Mshrs > 1) ? $clog2(Mshrs) : 1;
  localparam int unsigned CountBits = $clog2(Targets + 1);
  localparam int unsigned BackoffCycles = 32;
  localparam int unsigned BackoffBits = $clog2(BackoffCycles + 1);

  // The rotating pick wraps by truncation
  if ((Mshrs & (Mshrs - 1)) != 0) begin : gen_mshrs_error
    $error("stv_mshr_file: Mshrs must be a power of two");
  end

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [InstallIndexBits-1:0] install_index_t;

  typedef enum logic [3:0] {
    M_FREE    = 4'd0,
    M_WAIT_WB = 4'd1,
    M_SEND    = 4'd2,
    M_OUT     = 4'd3,
    M_BACKOFF = 4'd4,
    M_DATA    = 4'd5,
    M_READY   = 4'd6,
    M_VB_READ = 4'd7,
    M_VB_WAIT = 4'd8,
    M_VB_HOLD = 4'd9,
    M_KEEP    = 4'd10,
    M_MOVED   = 4'd11
  } mshr_state_e;

  // ===========================================================================
  // Entries
  // ===========================================================================

  mshr_state_e   [Mshrs-1:0]                  state_q;
  line_addr_t    [Mshrs-1:0]                  addr_q;
  fab_req_op_e   [Mshrs-1:0]                  op_q;
  way_t          [Mshrs-1:0]                  way_q;
  slot_t         [Mshrs-1:0]                  slot_q;
  logic          [Mshrs-1:0]                  store_q;
  logic          [Mshrs-1:0]                  lost_q;
  logic          [Mshrs-1:0]                  vb_q;
  thread_t       [Mshrs-1:0]                  owner_q;
  logic          [Mshrs-1:0]                  owner_write_q;
  logic          [Mshrs-1:0]                  cancel_q;
  logic          [Mshrs-1:0]                  retried_q;
  logic          [Mshrs-1:0][            1:0] beats_q;
  logic          [Mshrs-1:0]                  excl_q;
  logic          [Mshrs-1:0]                  gen_q;
  install_kind_e [Mshrs-1:0]                  kind_q;
  logic          [Mshrs-1:0]                  error_q;
  logic          [Mshrs-1:0][BackoffBits-1:0] backoff_q;
  logic          [Mshrs-1:0][    Targets-1:0] target_valid_q;
  target_t       [Mshrs-1:0][    Targets-1:0] target_q;

  logic          [Mshrs-1:0]                  valid;
  logic          [Mshrs-1:0]                  free;
  logic          [Mshrs-1:0]                  vb_active;

  // Oldest MSHR waiting to send, and the line moving to the install buffer
  logic                                       pending_any;
  index_t                                     pending_index;
  logic                                       move;
  index_t                                     move_index;

  // An MSHR whose id still rests after a resend is not allocated, so that a
  // new miss never waits behind the rest. A moved fill is found through its
  // install entry, so its MSHR is neither matched nor allocated.
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      valid[m] = !(state_q[m] inside {M_FREE, M_MOVED});
      free[m] = state_q[m] == M_FREE && !id_busy_i[m];
      vb_active[m] = state_q[m] inside {M_VB_READ, M_VB_WAIT, M_VB_HOLD} ||
                     (state_q[m] == M_READY && vb_q[m]);
    end
  end

  // ===========================================================================
  // Placement decision
  // ===========================================================================

  // A miss is placed in the cycle it is presented, from the entry flops and
  // the placements of the previous cycle, and the decision is registered.
  // The entries take it one cycle later, and the pipe learns the answer from
  // the accept flops in that cycle.
  logic           [      2:0] accept;
  line_addr_t     [      2:0] line;
  logic           [      2:0] swap_back;
  logic           [      2:0] new_alloc;
  logic           [      2:0] join_mshr;
  index_t         [      2:0] place_index;
  logic           [      2:0] inst_join;
  install_index_t [      2:0] inst_index;
  logic           [      2:0] group_store;
  logic           [Mshrs-1:0] to_unique;

  // Placements of the previous cycle
  logic           [      2:0] accept_q;
  logic           [      2:0] app_new_q;
  logic           [      2:0] app_join_q;
  index_t         [      2:0] app_index_q;
  logic           [      2:0] app_inst_q;
  install_index_t [      2:0] app_inst_index_q;
  logic           [      2:0] app_group_store_q;
  logic           [      2:0] app_swap_q;
  logic           [Mshrs-1:0] app_to_unique_q;
  line_addr_t     [      2:0] app_line_q;
  logic           [      2:0] app_store_q;
  logic           [      2:0] app_upgrade_q;
  thread_t        [      2:0] app_thread_q;
  target_t        [      2:0] app_target_q;
  logic           [      2:0] app_owner_write_q;
  way_t                       app_way_q;

  // Hand-over and give-back of the previous cycle, which a placement of
  // that cycle follows
  logic                       moved_q;
  index_t                     moved_index_q;
  install_index_t             moved_entry_q;
  logic                       yielded_q;
  index_t                     yielded_index_q;
  install_index_t             yielded_entry_q;

  logic           [      2:0] app_mshr;
  index_t         [      2:0] app_mshr_index;
  logic           [      2:0] app_inst;
  install_index_t [      2:0] app_inst_index;

  // The install buffer takes a hand-over into its lowest free entry, and only
  // an entry still waiting for its install gives its line back
  install_index_t             move_entry;
  install_index_t             back_entry;

  always_comb begin
    move_entry = '0;
    back_entry = '0;
    for (int e = Installs - 1; e >= 0; e--) begin
      if (!inst_valid_i[e]) begin
        move_entry = install_index_t'(e);
      end
      if (inst_open_i[e] && inst_addr_i[e] == back_i.addr) begin
        back_entry = install_index_t'(e);
      end
    end
  end

  // A join to an MSHR that handed its line over follows the line into its
  // install entry, and a join to an entry that gave its line back follows it
  // to the MSHR
  always_comb begin
    for (int unsigned p = 0; p < 3; p++) begin
      logic to_inst;
      logic to_mshr;
      to_inst           = app_join_q[p] && moved_q && moved_index_q == app_index_q[p];
      to_mshr           = app_inst_q[p] && yielded_q && yielded_entry_q == app_inst_index_q[p];
      app_mshr[p]       = app_new_q[p] || (app_join_q[p] && !to_inst) || to_mshr;
      app_mshr_index[p] = to_mshr ? yielded_index_q : app_index_q[p];
      app_inst[p]       = (app_inst_q[p] && !to_mshr) || to_inst;
      app_inst_index[p] = to_inst ? moved_entry_q : app_inst_index_q[p];
    end
  end

  // Entries as the decision sees them
  logic       [   Mshrs-1:0]      app_alloc;
  line_addr_t [   Mshrs-1:0]      eff_addr;
  logic       [   Mshrs-1:0]      eff_valid;
  logic       [   Mshrs-1:0]      eff_free;
  logic       [   Mshrs-1:0]      eff_unsent;
  logic       [   Mshrs-1:0]      kept;
  logic       [   Mshrs-1:0][2:0] room;
  logic       [Installs-1:0][2:0] inst_room;
  logic                           vb_busy;
  logic       [   Mshrs-1:0]      unsent_shared;

  // The MSHR picked for the REQ register in this cycle is no longer unsent.
  // One placed in the previous cycle may leave at once, so it is not
  // turned unique either.
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      unsent_shared[m] = op_q[m] == REQ_RD_SHARED && state_q[m] inside {M_WAIT_WB, M_SEND} &&
          !(pending_any && pending_index == index_t'(m)) && !retried_q[m];
      kept[m] = state_q[m] == M_KEEP;
    end
  end

  always_comb begin
    app_alloc = '0;
    eff_addr  = addr_q;
    vb_busy   = |vb_active || vb_install_busy_i;
    for (int unsigned p = 0; p < 3; p++) begin
      if (app_new_q[p]) begin
        app_alloc[app_index_q[p]] = 1'b1;
        eff_addr[app_index_q[p]]  = app_line_q[p];
        vb_busy |= app_swap_q[p];
      end
    end
    eff_valid  = valid | app_alloc;
    eff_free   = free & ~app_alloc;
    eff_unsent = unsent_shared & ~app_alloc;
  end

  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      int unsigned count;
      count = 0;
      for (int unsigned t = 0; t < Targets; t++) begin
        count += int'(target_valid_q[m][t]);
      end
      for (int unsigned p = 0; p < 3; p++) begin
        if (app_mshr[p] && !app_store_q[p] && app_mshr_index[p] == index_t'(m)) begin
          count++;
        end
      end
      for (int unsigned k = 0; k < 3; k++) begin
        room[m][k] = count + k < Targets;
      end
    end
    for (int unsigned e = 0; e < Installs; e++) begin
      int unsigned count;
      count = 0;
      for (int unsigned t = 0; t < Targets; t++) begin
        count += int'(inst_target_valid_i[e][t]);
      end
      for (int unsigned p = 0; p < 3; p++) begin
        if (app_inst[p] && !app_store_q[p] && app_inst_index[p] == install_index_t'(e)) begin
          count++;
        end
      end
      for (int unsigned k = 0; k < 3; k++) begin
        inst_room[e][k] = count + k < Targets;
      end
    end
  end

  stv_mshr_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .miss_valid_i   (miss_valid_i),
      .miss_i         (miss_i),
      .accept_o       (accept),
      .vb_committed_i (vb_committed_i),
      .valid_i        (eff_valid),
      .free_i         (eff_free),
      .addr_i         (eff_addr),
      .unsent_shared_i(eff_unsent),
      .kept_i         (kept),
      .room_i         (room),
      .vb_busy_i      (vb_busy),
      .inst_valid_i   (inst_valid_i),
      .inst_open_i    (inst_open_i),
      .inst_addr_i    (inst_addr_i),
      .inst_room_i    (inst_room),
      .line_o         (line),
      .swap_back_o    (swap_back),
      .new_alloc_o    (new_alloc),
      .join_mshr_o    (join_mshr),
      .index_o        (place_index),
      .inst_join_o    (inst_join),
      .inst_index_o   (inst_index),
      .group_store_o  (group_store),
      .to_unique_o    (to_unique),
      .thread_state_i (thread_state_i),
      .flash_i        (flash_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q          <= '0;
      app_new_q         <= '0;
      app_join_q        <= '0;
      app_inst_q        <= '0;
      app_swap_q        <= '0;
      app_to_unique_q   <= '0;
      app_store_q       <= '0;
      app_index_q       <= '0;
      app_inst_index_q  <= '0;
      app_group_store_q <= '0;
      app_line_q        <= '0;
      app_upgrade_q     <= '0;
      app_thread_q      <= '0;
      app_target_q      <= '0;
      app_owner_write_q <= '0;
      app_way_q         <= '0;
      moved_q           <= 1'b0;
      moved_index_q     <= '0;
      moved_entry_q     <= '0;
      yielded_q         <= 1'b0;
      yielded_index_q   <= '0;
      yielded_entry_q   <= '0;
    end else begin
      accept_q          <= accept;
      app_new_q         <= new_alloc;
      app_join_q        <= join_mshr;
      app_inst_q        <= inst_join;
      app_swap_q        <= swap_back & new_alloc;
      app_to_unique_q   <= to_unique;
      app_index_q       <= place_index;
      app_inst_index_q  <= inst_index;
      app_group_store_q <= group_store;
      app_line_q        <= line;
      app_way_q         <= st_way_i;
      for (int unsigned p = 0; p < 3; p++) begin
        app_store_q[p] <= miss_i[p].store;
        app_upgrade_q[p] <= miss_i[p].upgrade && miss_i[p].store;
        app_thread_q[p] <= miss_i[p].thread;
        app_target_q[p] <= miss_target(miss_i[p]);
        app_owner_write_q[p] <= !vb_committed_i[p] && thread_state_i[miss_i[p].thread].active &&
            !flash_i.commit[miss_i[p].thread];
        if (flash_i.rollback[miss_i[p].thread]) begin
          app_target_q[p].tracked <= 1'b0;
        end
      end
      moved_q         <= move;
      moved_index_q   <= move_index;
      moved_entry_q   <= move_entry;
      yielded_q       <= back_valid_i;
      yielded_index_q <= index_t'(back_i.id);
      yielded_entry_q <= back_entry;
    end
  end

  assign miss_accept_o = accept_q;

  // Joins of install entries take effect with the other placements
  always_comb begin
    for (int unsigned p = 0; p < 3; p++) begin
      inst_join_o[p]       = app_inst[p];
      inst_join_index_o[p] = app_inst_index[p];
      join_target_o[p]     = app_target_q[p];
      join_store_o[p]      = app_store_q[p];
    end
  end

  // ===========================================================================
  // Targets, with the placements applied
  // ===========================================================================

  logic    [Mshrs-1:0][Targets-1:0] target_valid_d;
  target_t [Mshrs-1:0][Targets-1:0] target_d;
  logic    [Mshrs-1:0]              store_d;

  // This cycle's rollbacks clear the tracked flags at the flops, and the hand-
  // over passes them on to the install record outside this block.
  always_comb begin
    target_valid_d = target_valid_q;
    target_d       = target_q;
    store_d        = store_q;

    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (!valid[m]) begin
        target_valid_d[m] = '0;
        store_d[m]        = 1'b0;
      end
    end

    for (int unsigned p = 0; p < 3; p++) begin
      logic placed;
      placed = 1'b0;
      if (app_mshr[p]) begin
        if (app_store_q[p]) begin
          store_d[app_mshr_index[p]] = 1'b1;
        end else begin
          for (int unsigned t = 0; t < Targets; t++) begin
            if (!placed && !target_valid_d[app_mshr_index[p]][t]) begin
              placed                               = 1'b1;
              target_valid_d[app_mshr_index[p]][t] = 1'b1;
              target_d[app_mshr_index[p]][t]       = app_target_q[p];
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Retry of refused stores
  // ===========================================================================

  // A refused store stays parked with no install to wake it, so it is woken
  // once an MSHR is free again. The wake leaves a flop.
  logic store_refused_q;
  logic store_retry;
  logic store_retry_q;

  assign store_retry   = store_refused_q && |eff_free && !vb_busy;
  assign store_retry_o = store_retry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_refused_q <= 1'b0;
      store_retry_q   <= 1'b0;
    end else begin
      store_retry_q <= store_retry;
      if (miss_valid_i[2] && miss_i[2].store && !accept[2]) begin
        store_refused_q <= 1'b1;
      end else if (store_retry) begin
        store_refused_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Writeback search: a line placed in the previous cycle, else a waiting MSHR
  // ===========================================================================

  // The writeback buffer and the victim buffer answer every search from flops
  // in the cycle after its address. The three miss ports are searched in the
  // cycle of the miss, straight from the pipes, and the poll of a waiting MSHR
  // one cycle ahead of its turn. The answers cover the entries of this cycle
  // except the lines that enter the two buffers from stv_mshr itself in this
  // cycle and the speculative entries that commit in it, which are added here.
  logic                   search_any;
  logic                   search_for_miss;
  logic       [      1:0] search_port;
  logic                   miss_clear;
  logic                   poll_clear;
  logic                   poll;
  logic                   poll_found;
  index_t                 poll_pick;
  index_t                 poll_index_q;
  logic                   poll_valid_q;
  line_addr_t             poll_addr_q;
  index_t                 poll_search_index_q;
  logic                   poll_search_valid_q;
  line_addr_t             poll_search_addr_q;
  index_t                 poll_ptr_q;
  logic       [Mshrs-1:0] waiting;
  logic       [Mshrs-1:0] still_waiting;
  logic                   poll_owed_q;

  // The poll gets the search back in the cycle after a new MSHR took it, so
  // a stream of misses cannot keep a waiting MSHR from its turn.
  always_comb begin
    search_any  = 1'b0;
    search_port = '0;
    for (int p = 2; p >= 0; p--) begin
      if (app_new_q[p] && !app_swap_q[p]) begin
        search_any  = 1'b1;
        search_port = 2'(p);
      end
    end
    search_for_miss = search_any && !(poll_owed_q && |waiting);
  end

  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      waiting[m] = state_q[m] == M_WAIT_WB;
    end
  end

  // The MSHR to poll is picked one cycle ahead, in rotating order so that one
  // long wait does not block the others, and its line leaves a flop. Its
  // answer is taken in the cycle after, when the poll has the turn. The MSHR
  // polled in this cycle is left out of the next pick.
  assign poll = poll_search_valid_q && waiting[poll_search_index_q] && !search_for_miss;

  always_comb begin
    still_waiting = waiting;
    if (poll) begin
      still_waiting[poll_search_index_q] = 1'b0;
    end
    poll_found = 1'b0;
    poll_pick  = '0;
    for (int unsigned step = 0; step < Mshrs; step++) begin
      index_t candidate;
      candidate = index_t'(int'(poll_ptr_q) + step);
      if (!poll_found && still_waiting[candidate]) begin
        poll_found = 1'b1;
        poll_pick  = candidate;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll_valid_q        <= 1'b0;
      poll_index_q        <= '0;
      poll_addr_q         <= '0;
      poll_search_valid_q <= 1'b0;
      poll_search_index_q <= '0;
      poll_search_addr_q  <= '0;
    end else begin
      poll_valid_q        <= poll_found;
      poll_index_q        <= poll_pick;
      poll_addr_q         <= addr_q[poll_pick];
      poll_search_valid_q <= poll_valid_q;
      poll_search_index_q <= poll_index_q;
      poll_search_addr_q  <= poll_addr_q;
    end
  end

  assign search_poll_addr_o = poll_addr_q;

  // Lines that a writeback allocation or a committed victim-buffer insert of
  // this cycle puts in a buffer. The insert of a thread that commits in this
  // cycle is stored committed.
  logic                   vb_insert_committed;
  logic                   miss_entering;
  logic                   poll_entering;
  logic [SearchPorts-1:0] search_found;

  assign vb_insert_committed = vb_insert_valid_i && vb_insert_ready_i &&
                               flash_i.commit[vb_insert_owner_i];

  always_comb begin
    miss_entering = (wb_offer_valid_i && wb_offer_addr_i == app_line_q[search_port]) ||
        (vb_insert_committed && vb_insert_addr_i == app_line_q[search_port]);
    poll_entering = (wb_offer_valid_i && wb_offer_addr_i == poll_search_addr_q) ||
        (vb_insert_committed && vb_insert_addr_i == poll_search_addr_q);
    for (int unsigned search = 0; search < SearchPorts; search++) begin
      search_found[search] = search_hit_i[search] || |(search_owner_i[search] & flash_i.commit);
    end
  end

  assign miss_clear = !search_found[search_port] && !miss_entering;
  assign poll_clear = !search_found[SearchPoll] && !poll_entering;

  // ===========================================================================
  // Fabric requests
  // ===========================================================================

  // Requests leave from a register that is loaded when it is empty or taken.
  // A new MSHR whose search finds no writeback goes straight into it when
  // nothing older waits, and otherwise waits in M_SEND for its turn.
  fab_req_t    pending_req;
  logic        req_valid_q;
  fab_req_t    req_q;
  logic        req_load;
  logic        pick_ack;
  logic        pick_pending;
  logic        bypass;
  fab_req_op_e bypass_op;

  function automatic fab_req_t mshr_req(fab_req_op_e op, int unsigned index, line_addr_t addr);
    fab_req_t req;
    req      = '0;
    req.op   = op;
    req.id   = fab_id_t'(FabIdMshrBase + index);
    req.addr = addr;
    return req;
  endfunction

  always_comb begin
    pending_any   = 1'b0;
    pending_index = '0;
    // A RETRY on a resting id waits out the rest without taking the port
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (state_q[m] == M_SEND && !id_busy_i[m]) begin
        pending_any   = 1'b1;
        pending_index = index_t'(m);
      end
    end
    // A store that joined in the previous cycle has made the line unique
    pending_req = mshr_req(
      app_to_unique_q[pending_index] ? REQ_RD_UNIQUE : op_q[pending_index],
      int'(pending_index),
      addr_q[pending_index]
    );
  end

  always_comb begin
    if (app_store_q[search_port] || app_group_store_q[search_port]) begin
      bypass_op = app_upgrade_q[search_port] ? REQ_UPGRADE : REQ_RD_UNIQUE;
    end else begin
      bypass_op = REQ_RD_SHARED;
    end
  end

  assign req_load = !req_valid_q || fab_req_ready_i;
  assign pick_ack = req_load && ack_valid_i;
  assign pick_pending = req_load && !ack_valid_i && pending_any;
  assign bypass       = req_load && !ack_valid_i && !pending_any && search_for_miss && miss_clear &&
                        !id_busy_i[app_index_q[search_port]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (req_load) begin
      req_valid_q <= pick_ack || pick_pending || bypass;
      if (pick_ack) begin
        req_q <= ack_i;
      end else if (pick_pending) begin
        req_q <= pending_req;
      end else begin
        req_q <= mshr_req(bypass_op, int'(app_index_q[search_port]), app_line_q[search_port]);
      end
    end
  end

  assign fab_req_valid_o = req_valid_q;
  assign fab_req_o       = req_q;

  // MSHR whose request entered the register in this cycle
  logic   sent;
  index_t sent_index;

  assign sent       = pick_pending;
  assign sent_index = pending_index;

  // ===========================================================================
  // Answers
  // ===========================================================================

  logic   rsp_hit;
  index_t rsp_index;
  logic   rdat_hit;
  index_t rdat_index;
  logic   fatal_hit;
  index_t fatal_index;
  logic   rdat_last;

  assign rsp_hit     = fab_rsp_valid_i && int'(fab_rsp_i.id) < FabIdMshrBase + Mshrs;
  assign rsp_index   = index_t'(fab_rsp_i.id);
  assign rdat_hit    = fab_rdat_valid_i && int'(fab_rdat_i.id) < FabIdMshrBase + Mshrs;
  assign rdat_index  = index_t'(fab_rdat_i.id);
  assign fatal_hit   = fab_fatal_valid_i && int'(fab_fatal_id_i) < FabIdMshrBase + Mshrs;
  assign fatal_index = index_t'(fab_fatal_id_i);
  assign fill_slot_o = slot_q;
  assign rdat_last   = rdat_hit && beats_q[rdat_index][!fab_rdat_i.beat];

  // ===========================================================================
  // Hand-over to the install buffer
  // ===========================================================================

  logic   ready_any;
  index_t ready_index;
  logic   move_bypass;
  logic   move_keep;

  // Ready lines take turns from a rotating start, so that no MSHR waits
  // behind a stream of lower-numbered ones
  index_t move_next_q;

  always_comb begin
    ready_any   = 1'b0;
    ready_index = '0;
    for (int step = Mshrs - 1; step >= 0; step--) begin
      index_t m;
      m = move_next_q + index_t'(step);
      if (state_q[m] == M_READY) begin
        ready_any   = 1'b1;
        ready_index = m;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_next_q <= '0;
    end else if (move && ready_any) begin
      move_next_q <= ready_index + 1'b1;
    end
  end

  // The last data beat moves its line at once when nothing older waits
  assign move_bypass  = rdat_last && !ready_any && state_q[rdat_index] inside {M_OUT, M_DATA};
  assign move         = move_ready_i && (ready_any || move_bypass);
  assign move_index   = ready_any ? ready_index : rdat_index;
  assign move_valid_o = move;
  assign move_wait_o  = ready_any;

  // Lines evicted or invalidated for a data error, unknown to the home node
  logic [Mshrs-1:0] dropped;

  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      dropped[m] = (evict_i && evict_addr_i == addr_q[m]) ||
          line_dropped(addr_q[m], update_all_valid_i, update_all_i);
    end
  end

  // Lines dropped in the two cycles before. A store's lookup read the line as
  // shared before such a drop was written, so an UPGRADE placed then must
  // start lost, as must one whose line is dropped while it is placed.
  localparam int unsigned DropSlots = UpdatePorts + 1;

  logic       [1:0][DropSlots-1:0] drop_valid_q;
  line_addr_t [1:0][DropSlots-1:0] drop_addr_q;
  logic       [2:0]                alloc_dropped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q <= '0;
      drop_addr_q  <= '0;
    end else begin
      for (int unsigned port = 0; port < UpdatePorts; port++) begin
        drop_valid_q[0][port] <= update_all_valid_i[port] &&
                                 update_all_i[port].kind == UPD_INVALIDATE;
        drop_addr_q[0][port] <= update_all_i[port].addr;
      end
      drop_valid_q[0][UpdatePorts] <= evict_i;
      drop_addr_q[0][UpdatePorts]  <= evict_addr_i;
      drop_valid_q[1]              <= drop_valid_q[0];
      drop_addr_q[1]               <= drop_addr_q[0];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < 3; p++) begin
      alloc_dropped[p] = (evict_i && evict_addr_i == app_line_q[p]) ||
          line_dropped(app_line_q[p], update_all_valid_i, update_all_i);
      for (int unsigned age = 0; age < 2; age++) begin
        for (int unsigned slot = 0; slot < DropSlots; slot++) begin
          alloc_dropped[p] |= drop_valid_q[age][slot] && drop_addr_q[age][slot] == app_line_q[p];
        end
      end
    end
  end

  always_comb begin
    logic excl;
    excl                = ready_any ? excl_q[move_index] : fab_rdat_i.exclusive;

    move_o              = '0;
    move_o.kind         = ready_any ? kind_q[move_index] : INSTALL_FILL;
    move_o.addr         = addr_q[move_index];
    move_o.slot         = slot_q[move_index];
    move_o.id           = fab_id_t'(FabIdMshrBase + int'(move_index));
    move_o.gen          = ready_any ? gen_q[move_index] : fab_rdat_i.gen;
    move_o.excl         = excl;
    move_o.lost         = lost_q[move_index];
    move_o.error        = ready_any && error_q[move_index];
    move_o.way          = way_q[move_index];
    move_o.owner        = owner_q[move_index];
    move_o.owner_write  = owner_write_q[move_index];
    move_o.keep         = move_o.kind == INSTALL_FILL && store_d[move_index] && !excl;
    move_o.store        = store_d[move_index] && !move_o.keep;
    move_target_valid_o = target_valid_d[move_index];
    move_target_o       = target_d[move_index];
  end

  assign move_keep = move && move_o.keep;

  // ===========================================================================
  // Victim buffer swap-back
  // ===========================================================================

  logic   vb_any;
  index_t vb_index;
  logic   vb_lock_any;
  index_t vb_lock_index;

  always_comb begin
    vb_any        = 1'b0;
    vb_index      = '0;
    vb_lock_any   = 1'b0;
    vb_lock_index = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (state_q[m] inside {M_VB_READ, M_VB_WAIT, M_VB_HOLD}) begin
        vb_any   = 1'b1;
        vb_index = index_t'(m);
      end
      if (vb_active[m]) begin
        vb_lock_any   = 1'b1;
        vb_lock_index = index_t'(m);
      end
    end
  end

  // Only one swap-back is under way at a time, and a new one is allocated only
  // after the install of the last one has ended. Its line, owner and fill slot
  // are therefore kept in flops of their own, which the read, the fill buffer
  // write and both swap-back locks leave from. A free MSHR keeps its slot
  // until it is allocated.
  line_addr_t vb_addr_q;
  thread_t    vb_owner_q;
  slot_t      vb_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_addr_q  <= '0;
      vb_owner_q <= '0;
      vb_slot_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < 3; p++) begin
        if (app_swap_q[p]) begin
          vb_addr_q  <= app_line_q[p];
          vb_owner_q <= app_thread_q[p];
          vb_slot_q  <= slot_q[app_index_q[p]];
        end
      end
    end
  end

  // The swap-back states of the one MSHR, without its index
  logic vb_reading;
  logic vb_holding;

  always_comb begin
    vb_reading = 1'b0;
    vb_holding = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      vb_reading |= state_q[m] == M_VB_READ;
      vb_holding |= state_q[m] == M_VB_HOLD && !cancel_q[m];
    end
  end

  // The victim buffer withdraws the read in a rollback of its owner, so the
  // request leaves flops
  assign vb_read_valid_o = vb_reading;
  assign vb_read_addr_o  = vb_addr_q;
  assign vb_read_owner_o = vb_owner_q;
  // The fill buffer may write the held line in a cycle that a data beat or a
  // rollback takes from the swap-back. The beat wins the write port, and the
  // line of a dropped swap-back is never read, so its write leaves flops.
  logic vb_hold_write;

  assign vb_hold_write_o = vb_holding;
  assign vb_hold_write   = vb_hold_write_o && !flash_i.rollback[owner_q[vb_index]] && !rdat_hit;
  assign vb_hold_slot_o  = vb_slot_q;
  // The lock stays up while the line waits in M_READY for the install buffer,
  // because the install entry's own lock rises only after the move and a
  // snoop planned in between would find the line nowhere
  // A swap-back placed in the previous cycle holds the lock already, so that
  // it rises in the cycle after the miss as before the placement was
  // registered
  line_addr_t vb_app_line;

  always_comb begin
    vb_app_line = vb_addr_q;
    for (int unsigned p = 0; p < 3; p++) begin
      if (app_swap_q[p]) begin
        vb_app_line = app_line_q[p];
      end
    end
  end

  assign vb_lock_o.valid = vb_lock_any || |app_swap_q;
  assign vb_lock_o.addr  = vb_app_line;

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= '{default: M_FREE};
      addr_q         <= '0;
      op_q           <= '{default: REQ_RD_SHARED};
      way_q          <= '0;
      store_q        <= '0;
      lost_q         <= '0;
      vb_q           <= '0;
      owner_q        <= '0;
      owner_write_q  <= '0;
      cancel_q       <= '0;
      retried_q      <= '0;
      beats_q        <= '0;
      excl_q         <= '0;
      gen_q          <= '0;
      kind_q         <= '{default: INSTALL_FILL};
      error_q        <= '0;
      backoff_q      <= '0;
      target_valid_q <= '0;
      target_q       <= '0;
      poll_ptr_q     <= '0;
      poll_owed_q    <= 1'b0;
      for (int unsigned m = 0; m < Mshrs; m++) begin
        slot_q[m] <= slot_t'(m);
      end
    end else begin
      target_valid_q <= target_valid_d;
      target_q       <= target_d;
      store_q        <= store_d;
      for (int unsigned m = 0; m < Mshrs; m++) begin
        for (int unsigned t = 0; t < Targets; t++) begin
          if (flash_i.rollback[target_d[m][t].thread]) begin
            target_q[m][t].tracked <= 1'b0;
          end
        end
      end

      if (poll) begin
        poll_ptr_q <= (int'(poll_search_index_q) == Mshrs - 1) ? '0 : poll_search_index_q + 1'b1;
      end
      poll_owed_q <= search_for_miss && |waiting;

      // New MSHRs
      for (int unsigned p = 0; p < 3; p++) begin
        if (app_new_q[p]) begin
          index_t  m;
          thread_t owner;
          m     = app_index_q[p];
          owner = app_thread_q[p];
          addr_q[m] <= app_line_q[p];
          lost_q[m] <= app_upgrade_q[p] && alloc_dropped[p];
          beats_q[m] <= '0;
          cancel_q[m] <= 1'b0;
          retried_q[m] <= 1'b0;
          error_q[m] <= 1'b0;
          vb_q[m] <= app_swap_q[p];
          owner_q[m] <= owner;
          way_q[m] <= app_way_q;
          owner_write_q[m] <= app_owner_write_q[p] && !flash_i.commit[owner] &&
              !flash_i.rollback[owner];
          if (app_store_q[p] || app_group_store_q[p]) begin
            op_q[m] <= app_upgrade_q[p] ? REQ_UPGRADE : REQ_RD_UNIQUE;
          end else begin
            op_q[m] <= REQ_RD_SHARED;
          end
          // A rollback in this cycle ends a swap-back as it would a started one
          if (app_swap_q[p] && flash_i.rollback[owner]) begin
            state_q[m] <= M_READY;
            kind_q[m]  <= INSTALL_DROP;
          end else if (app_swap_q[p]) begin
            state_q[m] <= M_VB_READ;
          end else if (search_for_miss && p == int'(search_port) && miss_clear) begin
            state_q[m] <= bypass ? M_OUT : M_SEND;
          end else begin
            state_q[m] <= M_WAIT_WB;
          end
        end
      end

      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (app_to_unique_q[m]) begin
          op_q[m] <= REQ_RD_UNIQUE;
        end
      end

      // Writeback wait over
      if (poll && poll_clear) begin
        state_q[poll_search_index_q] <= M_SEND;
      end

      // Request sent
      if (sent && state_q[sent_index] == M_SEND) begin
        state_q[sent_index] <= M_OUT;
      end

      // Backoff after RETRY
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (state_q[m] == M_BACKOFF) begin
          backoff_q[m] <= backoff_q[m] + 1'b1;
          if (int'(backoff_q[m]) == BackoffCycles - 1) begin
            state_q[m] <= M_SEND;
          end
        end
      end

      // Dataless answers
      if (rsp_hit && state_q[rsp_index] == M_OUT) begin
        if (fab_rsp_i.op == RSP_RETRY) begin
          // The request goes again unchanged after the backoff
          state_q[rsp_index]   <= M_BACKOFF;
          backoff_q[rsp_index] <= '0;
          retried_q[rsp_index] <= 1'b1;
        end else if (fab_rsp_i.op == RSP_GRANT_E && op_q[rsp_index] == REQ_UPGRADE) begin
          // A sharer's upgrade is granted without data
          state_q[rsp_index] <= M_READY;
          kind_q[rsp_index]  <= INSTALL_UPGRADE;
          excl_q[rsp_index]  <= 1'b1;
          gen_q[rsp_index]   <= fab_rsp_i.gen;
        end
      end

      // Data beats
      if (rdat_hit && state_q[rdat_index] inside {M_OUT, M_DATA}) begin
        beats_q[rdat_index][fab_rdat_i.beat] <= 1'b1;
        excl_q[rdat_index]                   <= fab_rdat_i.exclusive;
        gen_q[rdat_index]                    <= fab_rdat_i.gen;
        kind_q[rdat_index]                   <= INSTALL_FILL;
        state_q[rdat_index]                  <= rdat_last ? M_READY : M_DATA;
      end

      // Second timeout
      if (fatal_hit && state_q[fatal_index] == M_OUT) begin
        state_q[fatal_index] <= M_READY;
        kind_q[fatal_index]  <= INSTALL_DROP;
        error_q[fatal_index] <= 1'b1;
      end

      // Swap-back from the victim buffer
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (vb_q[m] && valid[m]) begin
          if (flash_i.commit[owner_q[m]]) begin
            owner_write_q[m] <= 1'b0;
          end
          if (flash_i.rollback[owner_q[m]]) begin
            owner_write_q[m] <= 1'b0;
            if (state_q[m] inside {M_VB_READ, M_VB_HOLD} ||
                (state_q[m] == M_READY && kind_q[m] == INSTALL_VB)) begin
              state_q[m] <= M_READY;
              kind_q[m]  <= INSTALL_DROP;
            end else if (state_q[m] == M_VB_WAIT) begin
              cancel_q[m] <= 1'b1;
            end
          end
        end
      end

      if (vb_read_valid_o && vb_read_ready_i && !flash_i.rollback[owner_q[vb_index]]) begin
        state_q[vb_index] <= M_VB_WAIT;
      end

      if (vb_read_rsp_valid_i && vb_any && state_q[vb_index] == M_VB_WAIT) begin
        if (cancel_q[vb_index] || flash_i.rollback[owner_q[vb_index]]) begin
          state_q[vb_index] <= M_READY;
          kind_q[vb_index]  <= INSTALL_DROP;
        end else begin
          state_q[vb_index] <= M_VB_HOLD;
        end
      end

      if (vb_hold_write) begin
        state_q[vb_index] <= M_READY;
        kind_q[vb_index]  <= INSTALL_VB;
        excl_q[vb_index]  <= 1'b1;
      end

      // Lines dropped while an upgrade of them is pending. The home node
      // still counts the L1 as a sharer and grants the upgrade without data.
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (dropped[m] && valid[m] && (op_q[m] == REQ_UPGRADE || state_q[m] == M_KEEP)) begin
          lost_q[m] <= 1'b1;
        end
      end

      // Hand-over. A store that joined a shared fill keeps its MSHR for the
      // upgrade that follows the install. A fill keeps it until the install
      // has found a way, so that the install can give its entry back.
      if (move) begin
        slot_q[move_index]         <= move_spare_slot_i;
        target_valid_q[move_index] <= '0;
        if (move_keep) begin
          state_q[move_index] <= M_KEEP;
          beats_q[move_index] <= '0;
        end else begin
          state_q[move_index] <= (move_o.kind == INSTALL_FILL) ? M_MOVED : M_FREE;
          store_q[move_index] <= 1'b0;
        end
      end

      // Way found
      for (int unsigned e = 0; e < Installs; e++) begin
        if (release_i[e] && state_q[index_t'(release_id_i[e])] == M_MOVED) begin
          state_q[index_t'(release_id_i[e])] <= M_FREE;
        end
      end

      // Fill given back by an install that found no way
      if (back_valid_i) begin
        state_q[index_t'(back_i.id)]        <= M_READY;
        slot_q[index_t'(back_i.id)]         <= back_i.slot;
        gen_q[index_t'(back_i.id)]          <= back_i.gen;
        excl_q[index_t'(back_i.id)]         <= back_i.excl;
        target_valid_q[index_t'(back_i.id)] <= back_target_valid_i;
        target_q[index_t'(back_i.id)]       <= back_target_i;
        store_q[index_t'(back_i.id)]        <= store_d[index_t'(back_i.id)] || back_store_i;
      end

      if (keep_done_i && state_q[index_t'(keep_done_id_i)] == M_KEEP) begin
        state_q[index_t'(keep_done_id_i)] <= M_SEND;
        op_q[index_t'(keep_done_id_i)]    <= REQ_UPGRADE;
        way_q[index_t'(keep_done_id_i)]   <= keep_done_way_i;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef FORMAL
  logic [Mshrs-1:0][Mshrs-1:0] formal_same_line;

  always_comb begin
    for (int unsigned a = 0; a < Mshrs; a++) begin
      for (int unsigned b = 0; b < Mshrs; b++) begin
        formal_same_line[a][b] = a < b && state_q[a] != M_FREE && state_q[b] != M_FREE &&
            addr_q[a] == addr_q[b];
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_no_two_mshrs_for_one_line : assert (formal_same_line == '0);
      f_every_mshr_busy : cover (&valid);
    end
  end
`endif

`ifndef SYNTHESIS
  logic [Mshrs-1:0][Mshrs-1:0] same_line;

  always_comb begin
    for (int unsigned a = 0; a < Mshrs; a++) begin
      for (int unsigned b = 0; b < Mshrs; b++) begin
        same_line[a][b] = a < b && state_q[a] != M_FREE && state_q[b] != M_FREE &&
            addr_q[a] == addr_q[b];
      end
    end
  end

  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_no_two_mshrs_for_one_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_line == '0);

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_valid_o && !fab_req_ready_i |=> fab_req_valid_o && $stable(
      fab_req_o
  ));

  a_alloc_on_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_new_q[0] |-> !valid[app_index_q[0]]);

  // Every answer belongs to a miss presented in the cycle before
  for (genvar p = 0; p < 3; p++) begin : gen_assert_miss
    a_accept_answers_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni) miss_accept_o[p] |-> $past(
        miss_valid_i[p]
    ));
  end

  a_placed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(app_mshr[0] && app_inst[0]) && !(app_mshr[1] && app_inst[1]) &&
      !(app_mshr[2] && app_inst[2]));

  a_join_live_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_mshr[0] |-> valid[app_mshr_index[0]] || app_alloc[app_mshr_index[0]]);

  a_bypass_free_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass |-> !pick_ack && !pick_pending);

  a_answer_for_live_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdat_hit |-> state_q[rdat_index] inside {M_OUT, M_DATA});

  a_freed_at_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdat_last && !ready_any && move_ready_i && !store_d[rdat_index] |=>
      state_q[$past(
      rdat_index
  )] != M_READY);

  a_vb_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(vb_active));

  a_back_for_moved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      back_valid_i |-> state_q[index_t'(back_i.id)] inside {M_MOVED, M_KEEP});

  a_no_move_with_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) back_valid_i |-> !move);

  a_vb_owner_slot_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_any |-> owner_q[vb_index] == vb_owner_q && slot_q[vb_index] == vb_slot_q);

  a_vb_addr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vb_lock_any |-> addr_q[vb_lock_index] == vb_addr_q &&
      (!vb_any || addr_q[vb_index] == vb_addr_q));

  a_keep_done_for_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep_done_i |-> state_q[index_t'(keep_done_id_i)] == M_KEEP);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
