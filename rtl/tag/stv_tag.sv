// =============================================================================
// stv_tag.sv : Tag copies, PLRU and victim choice
// =============================================================================

module stv_tag
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg          = StvDefaultCfg,
    parameter type      lookup_req_t = stv_pkg::lookup_req_t,
    parameter type      lookup_rsp_t = stv_pkg::lookup_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups (LD0, LD1, ST, SNP), answered one cycle later
    input  logic        [LookupPorts-1:0] lookup_valid_i,
    input  lookup_req_t [LookupPorts-1:0] lookup_req_i,
    output lookup_rsp_t [LookupPorts-1:0] lookup_rsp_o,

    // Victim choice for installs, on the snoop copy when it is idle
    input  logic        victim_valid_i,
    input  victim_req_t victim_i,
    output logic        victim_ready_o,
    output logic        victim_rsp_valid_o,
    output victim_rsp_t victim_rsp_o,

    // Tag of the line under scrub, on the snoop copy when nothing else uses it
    input  logic       scrub_valid_i,
    // Set and way are sized for the largest configuration
    // verilator lint_off UNUSEDSIGNAL
    input  set_t       scrub_set_i,
    input  way_t       scrub_way_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       scrub_ready_o,
    output logic       scrub_rsp_valid_o,
    output line_addr_t scrub_addr_o,
    output logic       scrub_tag_error_o,

    // Tag of a line whose state word failed parity, for the error log
    input  logic       locate_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  set_t       locate_set_i,
    input  way_t       locate_way_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       locate_ready_o,
    output logic       locate_rsp_valid_o,
    output line_addr_t locate_addr_o,
    output logic       locate_tag_error_o,

    // Line state updates (tag written on install) and flashes
    input logic         [UpdatePorts-1:0] update_valid_i,
    input line_update_t [UpdatePorts-1:0] update_i,
    input flash_t                         flash_i,

    // State words from stv_txs
    output set_t        [           LookupPorts-1:0]               state_set_o,
    input  line_state_t [           LookupPorts-1:0][Cfg.Ways-1:0] state_i,
    input  logic        [           LookupPorts-1:0]               state_error_i,
    output set_t                                                   victim_set_o,
    input  line_state_t [              Cfg.Ways-1:0]               victim_state_i,
    input  sdb_slot_t   [Cfg.StoreBufferEntries-1:0]               sdb_slot_i,

    // Line lost to a tag error in every copy
    output logic       kill_valid_o,
    output set_t       kill_set_o,
    output way_t       kill_way_o,
    output line_addr_t kill_addr_o,

    // RAS
    input  logic        inject_valid_i,
    input  inject_cmd_t inject_i,
    output logic        inject_done_o,
    output logic        err_valid_o,
    output err_event_t  err_o
);

  // ===========================================================================
  // Sizes and entries
  // ===========================================================================

  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned WayBits = way_bits(Cfg);
  localparam int unsigned TagBits = LineAddrBits - SetBits;
  localparam int unsigned Copies = LookupPorts;
  localparam int unsigned Touches = 4;
  localparam int unsigned TouchInstall = 3;

  // One spare bit per way fills the 33-bit slot of the 128x264 macro tiling
  localparam int unsigned EntryBits = TagBits + 2;

  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [SetBits-1:0] set_index_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [Cfg.Ways-1:0] way_mask_t;

  // Each helper takes its own field of the line address or entry
  // verilator lint_off UNUSEDSIGNAL
  function automatic tag_t tag_of(line_addr_t addr);
    return addr[LineAddrBits-1:SetBits];
  endfunction

  function automatic set_index_t set_of(line_addr_t addr);
    return addr[SetBits-1:0];
  endfunction

  function automatic entry_t entry_of(line_addr_t addr);
    return {1'b0, ^tag_of(addr), tag_of(addr)};
  endfunction

  function automatic logic entry_bad(entry_t entry);
    return ^entry[TagBits:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [WayBits-1:0] encode(way_mask_t mask);
    logic [WayBits-1:0] way;
    way = '0;
    for (int index = Cfg.Ways - 1; index >= 0; index--) begin
      if (mask[index]) way = WayBits'(index);
    end
    return way;
  endfunction

  // ===========================================================================
  // Repair controls
  // ===========================================================================

  logic                                    repair_detect;
  set_index_t                              repair_detect_set;
  logic                                    repair_read;
  logic                                    repair_check;
  set_index_t                              repair_set;
  logic       [  Copies-1:0]               repair_write;
  logic       [  Copies-1:0][Cfg.Ways-1:0] repair_ways;
  entry_t     [Cfg.Ways-1:0]               repair_data;
  logic                                    repair_kill;
  logic                                    repair_err_valid;
  err_event_t                              repair_err;
  logic       [ WayBits-1:0]               repair_kill_way;
  line_addr_t                              repair_kill_addr;
  logic                                    kill_valid_q;
  set_index_t                              kill_set_q;
  logic       [ WayBits-1:0]               kill_way_q;

  // ===========================================================================
  // Copy reads
  // ===========================================================================

  way_mask_t  [  Copies-1:0]               lookup_tag_match;
  way_mask_t  [  Copies-1:0]               lookup_parity_bad;
  way_mask_t  [  Copies-1:0]               lookup_raw;
  way_mask_t  [  Copies-1:0]               lookup_raw_match;
  way_mask_t  [  Copies-1:0]               lookup_raw_bad;
  way_mask_t  [  Copies-1:0]               lookup_kept_match;
  way_mask_t  [  Copies-1:0]               lookup_kept_bad;
  logic                                    victim_accept;
  logic                                    victim_accept_q;
  logic       [  Copies-1:0]               copy_rd_en;
  set_index_t [  Copies-1:0]               copy_rd_set;
  entry_t     [  Copies-1:0][Cfg.Ways-1:0] copy_rd_data;
  logic       [  Copies-1:0]               copy_wr_en;
  set_index_t [  Copies-1:0]               copy_wr_set;
  entry_t     [  Copies-1:0][Cfg.Ways-1:0] copy_wr_data;
  way_mask_t  [  Copies-1:0]               copy_wr_ways;

  // The snoop copy serves its lookups first, then a repair read, which takes
  // every copy, then a victim, a locate and a scrub read in that order. The
  // readys leave flops. A victim request taken in the cycle of a snoop lookup
  // is answered without valid, so the installer asks again, because its
  // answer is due two cycles after the request. A locate or a scrub request
  // reads in its own cycle when the copy is free and otherwise waits in its
  // register.
  logic                                    victim_read;
  logic                                    victim_lost_q;
  logic                                    side_free;
  logic                                    locate_accept;
  logic                                    locate_pending_q;
  logic                                    locate_read;
  logic                                    scrub_accept;
  logic                                    scrub_pending_q;
  logic                                    scrub_read;
  set_index_t                              locate_read_set;
  set_index_t                              scrub_read_set;

  assign victim_ready_o = !repair_read && !victim_accept_q;
  assign victim_accept = victim_valid_i && victim_ready_o;
  assign victim_read = victim_accept && !lookup_valid_i[LookupSnp];

  assign locate_ready_o = !locate_pending_q;
  assign locate_accept = locate_valid_i && locate_ready_o;
  assign scrub_ready_o = !scrub_pending_q;
  assign scrub_accept = scrub_valid_i && scrub_ready_o;

  assign side_free = !lookup_valid_i[LookupSnp] && !repair_read && !victim_accept;
  assign locate_read = (locate_pending_q || locate_accept) && side_free;
  assign scrub_read  = (scrub_pending_q || scrub_accept) && side_free &&
      !(locate_pending_q || locate_accept);

  always_comb begin
    for (int copy = 0; copy < Copies; copy++) begin
      copy_rd_en[copy]  = lookup_valid_i[copy] || repair_read;
      copy_rd_set[copy] = set_of(lookup_req_i[copy].addr);
      if (repair_read) begin
        copy_rd_set[copy] = repair_set;
      end
    end
    if (victim_read) begin
      copy_rd_en[LookupSnp]  = 1'b1;
      copy_rd_set[LookupSnp] = victim_i.set[SetBits-1:0];
    end
    if (scrub_read) begin
      copy_rd_en[LookupSnp]  = 1'b1;
      copy_rd_set[LookupSnp] = scrub_read_set;
    end
    if (locate_read) begin
      copy_rd_en[LookupSnp]  = 1'b1;
      copy_rd_set[LookupSnp] = locate_read_set;
    end
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : gen_copy
    stv_tag_copy #(
        .Sets     (Cfg.Sets),
        .Ways     (Cfg.Ways),
        .TagBits  (TagBits),
        .EntryBits(EntryBits)
    ) u_copy (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rd_en_i         (copy_rd_en[copy]),
        .rd_set_i        (copy_rd_set[copy]),
        .rd_data_o       (copy_rd_data[copy]),
        .wr_en_i         (copy_wr_en[copy]),
        .wr_set_i        (copy_wr_set[copy]),
        .wr_data_i       (copy_wr_data[copy]),
        .wr_ways_i       (copy_wr_ways[copy]),
        .cmp_load_i      (lookup_valid_i[copy]),
        .cmp_tag_i       (tag_of(lookup_req_i[copy].addr)),
        .cmp_match_o     (lookup_tag_match[copy]),
        .cmp_bad_o       (lookup_parity_bad[copy]),
        .cmp_raw_o       (lookup_raw[copy]),
        .cmp_raw_match_o (lookup_raw_match[copy]),
        .cmp_raw_bad_o   (lookup_raw_bad[copy]),
        .cmp_kept_match_o(lookup_kept_match[copy]),
        .cmp_kept_bad_o  (lookup_kept_bad[copy])
    );
  end

  // ===========================================================================
  // Lookup compare
  // ===========================================================================

  logic        [LookupPorts-1:0]              lookup_valid_q;
  logic        [LookupPorts-1:0]              lookup_stolen_q;
  set_index_t  [LookupPorts-1:0]              lookup_set_q;
  set_index_t  [LookupPorts-1:0]              lookup_set_d;
  way_mask_t   [LookupPorts-1:0]              lookup_bad;
  way_mask_t   [LookupPorts-1:0]              lookup_match;
  logic        [LookupPorts-1:0]              lookup_hit;
  logic        [LookupPorts-1:0][WayBits-1:0] lookup_way;
  line_state_t [LookupPorts-1:0]              lookup_state;
  logic        [LookupPorts-1:0]              lookup_tag_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q  <= '0;
      lookup_stolen_q <= '0;
    end else begin
      lookup_valid_q  <= lookup_valid_i;
      lookup_stolen_q <= repair_read ? lookup_valid_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < LookupPorts; port++) begin
      if (lookup_valid_i[port]) begin
        lookup_set_q[port] <= set_of(lookup_req_i[port].addr);
      end
    end
  end

  // The state words are read a cycle ahead, with the set lookup_set_q takes
  always_comb begin
    for (int port = 0; port < LookupPorts; port++) begin
      lookup_set_d[port] = lookup_valid_i[port] ? set_of(lookup_req_i[port].addr) :
          lookup_set_q[port];
    end
  end

  // A lookup whose read was taken by a repair answers tag_error and replays.
  // A parity error in any valid way also answers tag_error, because the line
  // may sit in that way and a miss would fetch a second copy of it.
  for (genvar port = 0; port < LookupPorts; port++) begin : gen_lookup
    stv_tag_hit #(
        .Ways(Cfg.Ways)
    ) u_hit (
        .tag_match_i (lookup_tag_match[port]),
        .parity_bad_i(lookup_parity_bad[port]),
        .stolen_i    (lookup_stolen_q[port]),
        .raw_i       (lookup_raw[port]),
        .raw_match_i (lookup_raw_match[port]),
        .raw_bad_i   (lookup_raw_bad[port]),
        .kept_match_i(lookup_kept_match[port]),
        .kept_bad_i  (lookup_kept_bad[port]),
        .state_i     (state_i[port]),
        .bad_o       (lookup_bad[port]),
        .match_o     (lookup_match[port]),
        .hit_o       (lookup_hit[port]),
        .way_o       (lookup_way[port]),
        .state_o     (lookup_state[port]),
        .tag_error_o (lookup_tag_error[port])
    );

    assign state_set_o[port] = set_t'(lookup_set_d[port]);

    always_comb begin
      lookup_rsp_o[port]             = '0;
      lookup_rsp_o[port].hit         = lookup_hit[port];
      lookup_rsp_o[port].way         = way_t'(lookup_way[port]);
      lookup_rsp_o[port].state       = lookup_state[port];
      lookup_rsp_o[port].tag_error   = lookup_tag_error[port];
      lookup_rsp_o[port].state_error = state_error_i[port];
    end
  end

  // ===========================================================================
  // Victim choice
  // ===========================================================================

  set_index_t                 victim_set_q;
  logic                       victim_forced_q;
  logic        [ WayBits-1:0] victim_forced_way_q;
  way_mask_t                  victim_blocked_d;
  way_mask_t                  victim_blocked_q;
  way_mask_t                  victim_bad;
  way_mask_t                  victim_passed;
  line_state_t [Cfg.Ways-1:0] victim_state;
  logic        [Cfg.Ways-2:0] victim_plru;
  logic                       victim_found;
  logic        [ WayBits-1:0] victim_way;

  // Ways with store data waiting or held by a clean copy, registered at
  // acceptance to keep the store data buffer off the answer path. A store
  // performed in the acceptance cycle has no slot until the next edge, so its
  // way is taken from the store update port.
  always_comb begin
    victim_blocked_d = victim_i.held[Cfg.Ways-1:0];
    for (int slot = 0; slot < Cfg.StoreBufferEntries; slot++) begin
      if (sdb_slot_i[slot].valid &&
          sdb_slot_i[slot].set[SetBits-1:0] == victim_i.set[SetBits-1:0]) begin
        victim_blocked_d[sdb_slot_i[slot].way[WayBits-1:0]] = 1'b1;
      end
    end
    if (update_valid_i[UpdateSt] && update_i[UpdateSt].kind == UPD_SET_WRITE &&
        update_i[UpdateSt].set[SetBits-1:0] == victim_i.set[SetBits-1:0]) begin
      victim_blocked_d[update_i[UpdateSt].way[WayBits-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_accept_q     <= 1'b0;
      victim_lost_q       <= 1'b0;
      victim_set_q        <= '0;
      victim_forced_q     <= 1'b0;
      victim_forced_way_q <= '0;
      victim_blocked_q    <= '0;
    end else begin
      victim_accept_q <= victim_accept;
      victim_lost_q   <= victim_accept && !victim_read;
      if (victim_accept) begin
        victim_set_q        <= victim_i.set[SetBits-1:0];
        victim_forced_q     <= victim_i.forced;
        victim_forced_way_q <= victim_i.way[WayBits-1:0];
        victim_blocked_q    <= victim_blocked_d;
      end
    end
  end

  // The state words are read a cycle ahead, for the answer and for the check
  // cycle of a repair, which follows its read cycle. No other cycle uses them,
  // so the request set is passed on whether or not a request is offered.
  assign victim_set_o = repair_read ? set_t'(repair_set) : victim_i.set;

  // A valid line that fails parity in the snoop copy is passed over like a
  // held way, because the copies not read here may still hold its tag. Its
  // read starts the repair. The check takes the state words as read, ahead
  // of this cycle's updates, to keep the parity tree off the late choice.
  always_comb begin
    for (int way = 0; way < Cfg.Ways; way++) begin
      victim_bad[way] = victim_state_i[way].valid && entry_bad(copy_rd_data[LookupSnp][way]);
    end
  end

  assign victim_passed = victim_blocked_q | victim_bad;

  // The answer leaves flops a cycle after the choice, so the choice takes the
  // state words with this cycle's updates and flashes applied, as the install
  // would have applied them on an answer in this cycle
  logic [UpdatePorts-1:0] update_in_set;

  always_comb begin
    for (int port = 0; port < UpdatePorts; port++) begin
      update_in_set[port] = update_valid_i[port] && update_i[port].set[SetBits-1:0] == victim_set_q;
    end
  end

  // Each way gathers the edits of the ports that name it, side by side. The
  // ports never meet on a line except the two loads with SET_READ and an
  // UPGRADE, which changes nothing here, so the edits do not need an order.
  always_comb begin
    logic               update_here;
    logic [Threads-1:0] add_rd;
    logic [Threads-1:0] add_wr;
    logic               make_dirty;
    logic               make_clean;
    logic               drop_excl;
    logic               drop_line;

    victim_state = victim_state_i;
    for (int way = 0; way < Cfg.Ways; way++) begin
      add_rd     = '0;
      add_wr     = '0;
      make_dirty = 1'b0;
      make_clean = 1'b0;
      drop_excl  = 1'b0;
      drop_line  = 1'b0;
      for (int port = 0; port < UpdatePorts; port++) begin
        update_here = update_in_set[port] && update_i[port].way[WayBits-1:0] == WayBits'(way);
        if (update_here && update_i[port].kind == UPD_SET_READ) begin
          add_rd = add_rd | update_i[port].rd;
        end
        if (update_here && update_i[port].kind == UPD_SET_WRITE) begin
          make_dirty = 1'b1;
          add_wr     = add_wr | update_i[port].wr;
        end
        if (update_here && update_i[port].kind inside {UPD_CLEAN, UPD_DOWNGRADE}) begin
          make_clean = 1'b1;
        end
        if (update_here && update_i[port].kind == UPD_DOWNGRADE) begin
          drop_excl = 1'b1;
        end
        if (update_here && update_i[port].kind == UPD_INVALIDATE) begin
          drop_line = 1'b1;
        end
      end
      victim_state[way].rd    = (victim_state[way].rd & {Threads{!drop_line}}) | add_rd;
      victim_state[way].wr    = (victim_state[way].wr & {Threads{!drop_line}}) | add_wr;
      victim_state[way].valid = victim_state[way].valid && !drop_line;
      victim_state[way].dirty = (victim_state[way].dirty || make_dirty) && !make_clean;
      victim_state[way].excl  = victim_state[way].excl && !drop_excl;
    end
    if (kill_valid_q && kill_set_q == victim_set_q) begin
      victim_state[kill_way_q] = '0;
    end
    for (int way = 0; way < Cfg.Ways; way++) begin
      for (int thread = 0; thread < Threads; thread++) begin
        if (flash_i.rollback[thread] && victim_state[way].wr[thread]) begin
          victim_state[way].valid = 1'b0;
        end
        if (flash_i.rollback[thread] || flash_i.commit[thread]) begin
          victim_state[way].rd[thread] = 1'b0;
          victim_state[way].wr[thread] = 1'b0;
        end
      end
    end
  end

  stv_tag_victim #(
      .Ways(Cfg.Ways)
  ) u_victim (
      .state_i  (victim_state),
      .plru_i   (victim_plru),
      .blocked_i(victim_passed),
      .found_o  (victim_found),
      .way_o    (victim_way)
  );

  logic        [ WayBits-1:0] victim_pick;
  logic                       victim_answer;
  logic                       victim_rsp_valid_q;
  logic        [ WayBits-1:0] victim_pick_q;
  set_index_t                 victim_rsp_set_q;
  line_state_t [Cfg.Ways-1:0] victim_states_q;
  tag_t        [Cfg.Ways-1:0] victim_tags_q;

  // A forced request is answered for its own way, whatever its class, once no
  // store data waits for that way, no clean copy holds it and its entry passes
  assign victim_pick = victim_forced_q ? victim_forced_way_q : victim_way;
  assign victim_answer = victim_accept_q && !victim_lost_q &&
      (victim_forced_q ? !victim_passed[victim_forced_way_q] : victim_found);

  // Every way's state and tag are registered with the choice, and the chosen
  // way is selected behind the flops, which keeps the late way choice off a
  // wide multiplexer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_rsp_valid_q <= 1'b0;
      victim_pick_q      <= '0;
      victim_rsp_set_q   <= '0;
      victim_states_q    <= '0;
      victim_tags_q      <= '0;
    end else begin
      victim_rsp_valid_q <= victim_answer;
      if (victim_accept_q) begin
        victim_pick_q    <= victim_pick;
        victim_rsp_set_q <= victim_set_q;
        victim_states_q  <= victim_state;
        for (int way = 0; way < Cfg.Ways; way++) begin
          victim_tags_q[way] <= copy_rd_data[LookupSnp][way][TagBits-1:0];
        end
      end
    end
  end

  assign victim_rsp_valid_o = victim_rsp_valid_q;
  assign victim_rsp_o.way   = way_t'(victim_pick_q);
  assign victim_rsp_o.state = victim_states_q[victim_pick_q];
  assign victim_rsp_o.addr  = {victim_tags_q[victim_pick_q], victim_rsp_set_q};

  // ===========================================================================
  // Scrub tag read
  // ===========================================================================

  logic                     scrub_read_q;
  set_index_t               scrub_set_q;
  logic       [WayBits-1:0] scrub_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_pending_q <= 1'b0;
      scrub_read_q    <= 1'b0;
    end else begin
      scrub_pending_q <= (scrub_pending_q || scrub_accept) && !scrub_read;
      scrub_read_q    <= scrub_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_accept) begin
      scrub_set_q <= scrub_set_i[SetBits-1:0];
      scrub_way_q <= scrub_way_i[WayBits-1:0];
    end
  end

  assign scrub_read_set = scrub_pending_q ? scrub_set_q : scrub_set_i[SetBits-1:0];

  // The answer leaves flops a cycle after the read, to keep the way select
  // and the parity tree behind the macro off the port
  logic       scrub_rsp_valid_q;
  line_addr_t scrub_addr_q;
  logic       scrub_tag_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_rsp_valid_q <= 1'b0;
      scrub_addr_q      <= '0;
      scrub_tag_error_q <= 1'b0;
    end else begin
      scrub_rsp_valid_q <= scrub_read_q;
      if (scrub_read_q) begin
        scrub_addr_q      <= {copy_rd_data[LookupSnp][scrub_way_q][TagBits-1:0], scrub_set_q};
        scrub_tag_error_q <= entry_bad(copy_rd_data[LookupSnp][scrub_way_q]);
      end
    end
  end

  assign scrub_rsp_valid_o = scrub_rsp_valid_q;
  assign scrub_addr_o      = scrub_addr_q;
  assign scrub_tag_error_o = scrub_tag_error_q;

  // ===========================================================================
  // Locate read
  // ===========================================================================

  logic                     locate_read_q;
  set_index_t               locate_set_q;
  logic       [WayBits-1:0] locate_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locate_pending_q <= 1'b0;
      locate_read_q    <= 1'b0;
    end else begin
      locate_pending_q <= (locate_pending_q || locate_accept) && !locate_read;
      locate_read_q    <= locate_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (locate_accept) begin
      locate_set_q <= locate_set_i[SetBits-1:0];
      locate_way_q <= locate_way_i[WayBits-1:0];
    end
  end

  assign locate_read_set = locate_pending_q ? locate_set_q : locate_set_i[SetBits-1:0];

  // Registered answer, as for the scrub read
  logic       locate_rsp_valid_q;
  line_addr_t locate_addr_q;
  logic       locate_tag_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locate_rsp_valid_q <= 1'b0;
      locate_addr_q      <= '0;
      locate_tag_error_q <= 1'b0;
    end else begin
      locate_rsp_valid_q <= locate_read_q;
      if (locate_read_q) begin
        locate_addr_q      <= {copy_rd_data[LookupSnp][locate_way_q][TagBits-1:0], locate_set_q};
        locate_tag_error_q <= entry_bad(copy_rd_data[LookupSnp][locate_way_q]);
      end
    end
  end

  assign locate_rsp_valid_o = locate_rsp_valid_q;
  assign locate_addr_o      = locate_addr_q;
  assign locate_tag_error_o = locate_tag_error_q;

  // ===========================================================================
  // PLRU
  // ===========================================================================

  logic       [Touches-1:0]              touch_valid;
  set_index_t [Touches-1:0]              touch_set;
  logic       [Touches-1:0][WayBits-1:0] touch_way;
  logic                                  install;
  set_index_t                            install_set;
  logic       [WayBits-1:0]              install_way;
  line_addr_t                            install_addr;

  always_comb begin
    install      = 1'b0;
    install_set  = update_i[UpdateMshr].set[SetBits-1:0];
    install_way  = update_i[UpdateMshr].way[WayBits-1:0];
    install_addr = update_i[UpdateMshr].addr;
    for (int port = UpdatePorts - 1; port >= 0; port--) begin
      if (update_valid_i[port] && update_i[port].kind == UPD_INSTALL) begin
        install      = 1'b1;
        install_set  = update_i[port].set[SetBits-1:0];
        install_way  = update_i[port].way[WayBits-1:0];
        install_addr = update_i[port].addr;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < TouchInstall; port++) begin
      touch_valid[port] = lookup_valid_q[port] && lookup_hit[port] && lookup_bad[port] == '0;
      touch_set[port]   = lookup_set_q[port];
      touch_way[port]   = lookup_way[port];
    end
    touch_valid[TouchInstall] = install;
    touch_set[TouchInstall]   = install_set;
    touch_way[TouchInstall]   = install_way;
  end

  stv_tag_plru #(
      .Sets   (Cfg.Sets),
      .Ways   (Cfg.Ways),
      .Touches(Touches)
  ) u_plru (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .touch_valid_i(touch_valid),
      .touch_set_i  (touch_set),
      .touch_way_i  (touch_way),
      .read_set_i   (victim_set_q),
      .read_bits_o  (victim_plru)
  );

  // ===========================================================================
  // Parity repair
  // ===========================================================================

  always_comb begin
    repair_detect = 1'b0;
    repair_detect_set = victim_set_q;
    if (victim_accept_q && !victim_lost_q && victim_bad != '0) begin
      repair_detect = 1'b1;
    end
    for (int port = LookupPorts - 1; port >= 0; port--) begin
      if (lookup_valid_q[port] && !lookup_stolen_q[port] && lookup_bad[port] != '0) begin
        repair_detect = 1'b1;
        repair_detect_set = lookup_set_q[port];
      end
    end
  end

  stv_tag_repair #(
      .Cfg      (Cfg),
      .Copies   (Copies),
      .EntryBits(EntryBits)
  ) u_repair (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .detect_valid_i(repair_detect),
      .detect_set_i  (repair_detect_set),
      .read_o        (repair_read),
      .set_o         (repair_set),
      .check_o       (repair_check),
      .entry_i       (copy_rd_data),
      .state_i       (victim_state_i),
      .install_i     (install),
      .write_o       (repair_write),
      .write_ways_o  (repair_ways),
      .write_data_o  (repair_data),
      .kill_valid_o  (repair_kill),
      .kill_way_o    (repair_kill_way),
      .kill_addr_o   (repair_kill_addr),
      .err_valid_o   (repair_err_valid),
      .err_o         (repair_err)
  );

  // The error event leaves a flop, a cycle after the repair acts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      err_valid_o <= repair_err_valid;
      if (repair_err_valid) begin
        err_o <= repair_err;
      end
    end
  end

  // The kill leaves flops a cycle after the check, to keep the install port
  // and the state words off its path. stv_txs lets an install of the line in
  // the kill cycle win, and the victim choice of that cycle applies the kill.
  line_addr_t kill_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_valid_q <= 1'b0;
      kill_set_q   <= '0;
      kill_way_q   <= '0;
      kill_addr_q  <= '0;
    end else begin
      kill_valid_q <= repair_kill;
      if (repair_kill) begin
        kill_set_q  <= repair_set;
        kill_way_q  <= repair_kill_way;
        kill_addr_q <= repair_kill_addr;
      end
    end
  end

  assign kill_valid_o = kill_valid_q;
  assign kill_set_o   = set_t'(kill_set_q);
  assign kill_way_o   = way_t'(kill_way_q);
  assign kill_addr_o  = kill_addr_q;

  // ===========================================================================
  // Tag writes and injection
  // ===========================================================================

  entry_t [   Copies-1:0][Cfg.Ways-1:0] write_data;
  logic   [   Copies-1:0]               inject_hit;
  logic   [   Copies-1:0][ WayBits-1:0] inject_way;
  logic   [EntryBits-1:0]               inject_flip;

  always_comb begin
    for (int copy = 0; copy < Copies; copy++) begin
      copy_wr_en[copy]   = install || repair_write[copy];
      copy_wr_set[copy]  = install ? install_set : repair_set;
      copy_wr_ways[copy] = repair_ways[copy];
      write_data[copy]   = repair_data;
      if (install) begin
        copy_wr_ways[copy] = '0;
        copy_wr_ways[copy][install_way] = 1'b1;
        for (int way = 0; way < Cfg.Ways; way++) begin
          write_data[copy][way] = entry_of(install_addr);
        end
      end
    end
  end

  // The flips go into the lowest written way of every selected copy written.
  // The done pulse leaves a flop, so the command is still offered in the
  // cycle after the flip and must not land a second time.
  logic inject_done_q;

  always_comb begin
    for (int copy = 0; copy < Copies; copy++) begin
      inject_hit[copy] = inject_valid_i && inject_i.target == INJ_TAG &&
          inject_i.copies[copy] && copy_wr_en[copy] && !inject_done_q;
      inject_way[copy] = encode(copy_wr_ways[copy]);
      copy_wr_data[copy] = write_data[copy];
      if (inject_hit[copy]) begin
        copy_wr_data[copy][inject_way[copy]] = write_data[copy][inject_way[copy]] ^ inject_flip;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_done_q <= 1'b0;
    end else begin
      inject_done_q <= inject_hit != '0;
    end
  end

  assign inject_done_o = inject_done_q;

  // Positions past the parity bit flip nothing
  always_comb begin
    inject_flip = '0;
    for (int bit_index = 0; bit_index <= TagBits; bit_index++) begin
      if ((inject_i.bits[0] && int'(inject_i.pos0) == bit_index) ||
          (inject_i.bits[1] && int'(inject_i.pos1) == bit_index)) begin
        inject_flip[bit_index] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  way_mask_t                   victim_written;
  logic      [UpdatePorts-1:0] install_valid;

  always_comb begin
    for (int way = 0; way < Cfg.Ways; way++) begin
      victim_written[way] = victim_state[way].valid && victim_state[way].wr != '0;
    end
    for (int port = 0; port < UpdatePorts; port++) begin
      install_valid[port] = update_valid_i[port] && update_i[port].kind == UPD_INSTALL;
    end
  end

  // A stolen lookup compares the tags of the repair's set with the valid bits
  // of its own, so it may match several ways. It answers without a hit.
  for (genvar port = 0; port < LookupPorts; port++) begin : gen_lookup_check
    a_hit_one_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_valid_q[port] && !lookup_stolen_q[port] |-> $onehot0(
        lookup_match[port]
    ));

    a_tag_error_split :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_tag_error[port] == (lookup_bad[port] != '0 || lookup_stolen_q[port]));

    a_stolen_no_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_stolen_q[port] |-> !lookup_hit[port] && lookup_tag_error[port] &&
        lookup_state[port] == '0);
  end

  a_scrub_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_read |-> !victim_read && !locate_read && !repair_read && !lookup_valid_i[LookupSnp]);

  a_locate_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locate_read |-> !victim_read && !repair_read && !lookup_valid_i[LookupSnp]);

  a_victim_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_read |-> !repair_read && !lookup_valid_i[LookupSnp]);

  // A waiting side read holds its request and is answered once
  a_locate_wait_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locate_pending_q |-> !locate_accept ##1 $stable(
      locate_set_q
  ) && $stable(
      locate_way_q
  ));

  a_scrub_wait_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_pending_q |-> !scrub_accept ##1 $stable(
      scrub_set_q
  ) && $stable(
      scrub_way_q
  ));

  a_victim_lost_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_lost_q |=> !victim_rsp_valid_o);

  a_kill_after_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_valid_o |-> $past(repair_check));

  // The victim answer and a repair check share the state-word read
  a_victim_read_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(victim_accept_q && repair_check));

  a_victim_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_rsp_valid_o |-> $past(
      victim_accept_q
  ));

  a_victim_one_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_accept_q |-> !victim_accept);

  a_victim_not_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_answer |-> !victim_blocked_q[victim_pick]);

  // No answer names a valid line whose snoop copy entry fails parity
  logic victim_pick_bad;

  assign victim_pick_bad = victim_state[victim_pick].valid && entry_bad(
      copy_rd_data[LookupSnp][victim_pick]
  );

  a_victim_entry_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_answer |-> !victim_pick_bad);

  // The registered blocked ways must cover every slot present at the choice
  way_mask_t victim_live_blocked;

  always_comb begin
    victim_live_blocked = '0;
    for (int slot = 0; slot < Cfg.StoreBufferEntries; slot++) begin
      if (sdb_slot_i[slot].valid && sdb_slot_i[slot].set[SetBits-1:0] == victim_set_q) begin
        victim_live_blocked[sdb_slot_i[slot].way[WayBits-1:0]] = 1'b1;
      end
    end
  end

  a_victim_no_pending_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_answer |-> !victim_live_blocked[victim_pick]);

  // A W way is chosen only when every other way is passed over or also has W
  a_victim_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_answer && victim_written[victim_way] |-> (victim_passed | victim_written) == '1);

  a_one_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(install_valid) <= 1);

  a_no_repair_with_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install |-> repair_write == '0 && !repair_kill);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
