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

  // ===========================================================================
  // Copy reads
  // ===========================================================================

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
  // every copy, then a locate, a victim and a scrub read in that order
  logic                                    locate_accept;

  assign locate_ready_o = !lookup_valid_i[LookupSnp] && !repair_read;
  assign locate_accept  = locate_valid_i && locate_ready_o;

  assign victim_ready_o = locate_ready_o && !locate_valid_i && !victim_accept_q;
  assign victim_accept  = victim_valid_i && victim_ready_o;

  logic scrub_accept;

  assign scrub_ready_o = locate_ready_o && !locate_valid_i && !victim_valid_i;
  assign scrub_accept  = scrub_valid_i && scrub_ready_o;

  always_comb begin
    for (int copy = 0; copy < Copies; copy++) begin
      copy_rd_en[copy]  = lookup_valid_i[copy] || repair_read;
      copy_rd_set[copy] = set_of(lookup_req_i[copy].addr);
      if (repair_read) begin
        copy_rd_set[copy] = repair_set;
      end
    end
    if (victim_accept) begin
      copy_rd_en[LookupSnp]  = 1'b1;
      copy_rd_set[LookupSnp] = victim_i.set[SetBits-1:0];
    end
    if (scrub_accept) begin
      copy_rd_en[LookupSnp]  = 1'b1;
      copy_rd_set[LookupSnp] = scrub_set_i[SetBits-1:0];
    end
    if (locate_accept) begin
      copy_rd_en[LookupSnp]  = 1'b1;
      copy_rd_set[LookupSnp] = locate_set_i[SetBits-1:0];
    end
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : gen_copy
    stv_tag_copy #(
        .Sets     (Cfg.Sets),
        .Ways     (Cfg.Ways),
        .EntryBits(EntryBits)
    ) u_copy (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (copy_rd_en[copy]),
        .rd_set_i (copy_rd_set[copy]),
        .rd_data_o(copy_rd_data[copy]),
        .wr_en_i  (copy_wr_en[copy]),
        .wr_set_i (copy_wr_set[copy]),
        .wr_data_i(copy_wr_data[copy]),
        .wr_ways_i(copy_wr_ways[copy])
    );
  end

  // ===========================================================================
  // Lookup compare
  // ===========================================================================

  logic       [LookupPorts-1:0]              lookup_valid_q;
  logic       [LookupPorts-1:0]              lookup_stolen_q;
  set_index_t [LookupPorts-1:0]              lookup_set_q;
  set_index_t [LookupPorts-1:0]              lookup_set_d;
  tag_t       [LookupPorts-1:0]              lookup_tag_q;
  way_mask_t  [LookupPorts-1:0]              lookup_bad;
  way_mask_t  [LookupPorts-1:0]              lookup_match;
  logic       [LookupPorts-1:0]              lookup_hit;
  logic       [LookupPorts-1:0][WayBits-1:0] lookup_way;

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
        lookup_tag_q[port] <= tag_of(lookup_req_i[port].addr);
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
    always_comb begin
      for (int way = 0; way < Cfg.Ways; way++) begin
        lookup_bad[port][way] = state_i[port][way].valid && entry_bad(copy_rd_data[port][way]);
        lookup_match[port][way] = state_i[port][way].valid && !lookup_bad[port][way] &&
            copy_rd_data[port][way][TagBits-1:0] == lookup_tag_q[port];
      end
    end

    assign lookup_hit[port]  = lookup_match[port] != '0 && !lookup_stolen_q[port];
    assign lookup_way[port]  = encode(lookup_match[port]);
    assign state_set_o[port] = set_t'(lookup_set_d[port]);

    always_comb begin
      lookup_rsp_o[port]             = '0;
      lookup_rsp_o[port].hit         = lookup_hit[port];
      lookup_rsp_o[port].way         = way_t'(lookup_way[port]);
      lookup_rsp_o[port].state       = lookup_hit[port] ? state_i[port][lookup_way[port]] : '0;
      lookup_rsp_o[port].tag_error   = lookup_bad[port] != '0 || lookup_stolen_q[port];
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
      victim_set_q        <= '0;
      victim_forced_q     <= 1'b0;
      victim_forced_way_q <= '0;
      victim_blocked_q    <= '0;
    end else begin
      victim_accept_q <= victim_accept;
      if (victim_accept) begin
        victim_set_q        <= victim_i.set[SetBits-1:0];
        victim_forced_q     <= victim_i.forced;
        victim_forced_way_q <= victim_i.way[WayBits-1:0];
        victim_blocked_q    <= victim_blocked_d;
      end
    end
  end

  // The state words are read a cycle ahead, for the answer and for the check
  // cycle of a repair, which follows its read cycle
  always_comb begin
    victim_set_o = set_t'(victim_set_q);
    if (repair_read) begin
      victim_set_o = set_t'(repair_set);
    end else if (victim_valid_i) begin
      victim_set_o = victim_i.set;
    end
  end

  always_comb begin
    for (int way = 0; way < Cfg.Ways; way++) begin
      victim_bad[way] = victim_state_i[way].valid && entry_bad(copy_rd_data[LookupSnp][way]);
    end
  end

  // The answer leaves flops a cycle after the choice, so the choice takes the
  // state words with this cycle's updates and flashes applied, as the install
  // would have applied them on an answer in this cycle
  always_comb begin
    logic [WayBits-1:0] update_way;

    victim_state = victim_state_i;
    for (int port = 0; port < UpdatePorts; port++) begin
      update_way = update_i[port].way[WayBits-1:0];
      if (update_valid_i[port] && update_i[port].set[SetBits-1:0] == victim_set_q) begin
        unique case (update_i[port].kind)
          UPD_SET_READ: begin
            victim_state[update_way].rd = victim_state[update_way].rd | update_i[port].rd;
          end
          UPD_SET_WRITE: begin
            victim_state[update_way].dirty = 1'b1;
            victim_state[update_way].wr    = victim_state[update_way].wr | update_i[port].wr;
          end
          UPD_CLEAN: victim_state[update_way].dirty = 1'b0;
          UPD_DOWNGRADE: begin
            victim_state[update_way].excl  = 1'b0;
            victim_state[update_way].dirty = 1'b0;
          end
          UPD_INVALIDATE: begin
            victim_state[update_way].valid = 1'b0;
            victim_state[update_way].rd    = '0;
            victim_state[update_way].wr    = '0;
          end
          default:   ;
        endcase
      end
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
      .blocked_i(victim_blocked_q),
      .found_o  (victim_found),
      .way_o    (victim_way)
  );

  logic        [WayBits-1:0] victim_pick;
  logic                      victim_answer;
  logic                      victim_rsp_valid_q;
  victim_rsp_t               victim_rsp_q;

  // A forced request is answered for its own way, whatever its class, once no
  // store data waits for that way and no clean copy holds it
  assign victim_pick = victim_forced_q ? victim_forced_way_q : victim_way;
  assign victim_answer = victim_accept_q &&
      (victim_forced_q ? !victim_blocked_q[victim_forced_way_q] : victim_found);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_rsp_valid_q <= 1'b0;
      victim_rsp_q       <= '0;
    end else begin
      victim_rsp_valid_q <= victim_answer;
      if (victim_accept_q) begin
        victim_rsp_q.way       <= way_t'(victim_pick);
        victim_rsp_q.state     <= victim_state[victim_pick];
        victim_rsp_q.addr      <= {copy_rd_data[LookupSnp][victim_pick][TagBits-1:0], victim_set_q};
        victim_rsp_q.tag_error <= victim_bad[victim_pick];
      end
    end
  end

  assign victim_rsp_valid_o = victim_rsp_valid_q;
  assign victim_rsp_o       = victim_rsp_q;

  // ===========================================================================
  // Scrub tag read
  // ===========================================================================

  logic                     scrub_accept_q;
  set_index_t               scrub_set_q;
  logic       [WayBits-1:0] scrub_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_accept_q <= 1'b0;
    end else begin
      scrub_accept_q <= scrub_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_accept) begin
      scrub_set_q <= scrub_set_i[SetBits-1:0];
      scrub_way_q <= scrub_way_i[WayBits-1:0];
    end
  end

  assign scrub_rsp_valid_o = scrub_accept_q;
  assign scrub_addr_o      = {copy_rd_data[LookupSnp][scrub_way_q][TagBits-1:0], scrub_set_q};
  assign scrub_tag_error_o = entry_bad(copy_rd_data[LookupSnp][scrub_way_q]);

  // ===========================================================================
  // Locate read
  // ===========================================================================

  logic                     locate_accept_q;
  set_index_t               locate_set_q;
  logic       [WayBits-1:0] locate_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locate_accept_q <= 1'b0;
    end else begin
      locate_accept_q <= locate_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (locate_accept) begin
      locate_set_q <= locate_set_i[SetBits-1:0];
      locate_way_q <= locate_way_i[WayBits-1:0];
    end
  end

  assign locate_rsp_valid_o = locate_accept_q;
  assign locate_addr_o      = {copy_rd_data[LookupSnp][locate_way_q][TagBits-1:0], locate_set_q};
  assign locate_tag_error_o = entry_bad(copy_rd_data[LookupSnp][locate_way_q]);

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
    if (victim_accept_q && victim_bad != '0) begin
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
      .kill_addr_o   (kill_addr_o),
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

  assign kill_valid_o = repair_kill;
  assign kill_set_o   = set_t'(repair_set);
  assign kill_way_o   = way_t'(repair_kill_way);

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

  for (genvar port = 0; port < LookupPorts; port++) begin : gen_lookup_check
    a_hit_one_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_q[port] |-> $onehot0(
        lookup_match[port]
    ));
  end

  a_scrub_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_accept |-> !victim_accept && !locate_accept && !repair_read &&
      !lookup_valid_i[LookupSnp]);

  a_locate_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locate_accept |-> !victim_accept && !repair_read && !lookup_valid_i[LookupSnp]);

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
      victim_answer |-> !victim_blocked_q[victim_way]);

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

  // A W way is chosen only when every other way is blocked or also has W
  a_victim_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_answer && victim_written[victim_way] |-> (victim_blocked_q | victim_written) == '1);

  a_one_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(install_valid) <= 1);

  a_no_repair_with_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install |-> repair_write == '0 && !repair_kill);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
