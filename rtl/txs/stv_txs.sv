// =============================================================================
// stv_txs.sv : Line state words and transactional bits
// =============================================================================

module stv_txs
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Line state updates
    input logic         [UpdatePorts-1:0] update_valid_i,
    input line_update_t [UpdatePorts-1:0] update_i,

    // Line lost to a tag error in every copy
    input logic       kill_valid_i,
    input set_t       kill_set_i,
    input way_t       kill_way_i,
    input line_addr_t kill_addr_i,

    // State word reads
    input  set_t        [LookupPorts-1:0]               state_set_i,
    output line_state_t [LookupPorts-1:0][Cfg.Ways-1:0] state_o,
    output logic        [LookupPorts-1:0]               state_error_o,
    input  set_t                                        victim_set_i,
    output line_state_t [   Cfg.Ways-1:0]               victim_state_o,
    input  set_t                                        scrub_set_i,
    input  way_t                                        scrub_way_i,
    output line_state_t                                 scrub_state_o,

    // Read-set lines lost to an invalidation
    output logic        [UpdatePorts-1:0] sig_insert_valid_o,
    output sig_insert_t [UpdatePorts-1:0] sig_insert_o,

    // Flash operations and thread state
    input  flash_t                            flash_i,
    input  copy_keep_t    [CopyKeepSlots-1:0] copy_keep_i,
    input  thread_state_t [      Threads-1:0] thread_state_i,
    output logic          [      Threads-1:0] abort_valid_o,
    output abort_req_t    [      Threads-1:0] abort_o,
    output logic                              parity_error_o,

    // Flush of an error-marked line
    output logic flush_valid_o,
    output set_t flush_set_o,
    output way_t flush_way_o,

    // Tag read of a line that failed parity
    output logic       locate_valid_o,
    output set_t       locate_set_o,
    output way_t       locate_way_o,
    input  logic       locate_ready_i,
    input  logic       locate_rsp_valid_i,
    input  line_addr_t locate_addr_i,
    input  logic       locate_tag_error_i,

    // RAS
    input  logic        inject_valid_i,
    // The tag copy select of the command does not apply to state words
    // verilator lint_off UNUSEDSIGNAL
    input  inject_cmd_t inject_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        inject_done_o,
    output logic        err_valid_o,
    output err_event_t  err_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned WayBits = way_bits(Cfg);

  // Bit positions of a state word, as numbered by the STATE injection target
  localparam int unsigned PosW0 = 0;
  localparam int unsigned PosR0 = 2;
  localparam int unsigned PosError = 4;
  localparam int unsigned PosExcl = 5;
  localparam int unsigned PosDirty = 6;
  localparam int unsigned PosValid = 7;
  localparam int unsigned PosParity = 8;
  localparam int unsigned StateBits = 9;

  // One bit of every line, indexed by set and then way
  typedef logic [Cfg.Sets-1:0][Cfg.Ways-1:0] plane_t;
  typedef logic [SetBits-1:0] set_index_t;
  typedef logic [WayBits-1:0] way_index_t;

  // Set and way fields are sized for the largest configuration
  // verilator lint_off UNUSEDSIGNAL
  function automatic set_index_t set_of(set_t set);
    return set[SetBits-1:0];
  endfunction

  function automatic way_index_t way_of(way_t way);
    return way[WayBits-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // One-hot line select, decoded per set and per way
  function automatic plane_t decode(logic enable, set_t set, way_t way);
    logic   [Cfg.Sets-1:0] set_hit;
    logic   [Cfg.Ways-1:0] way_hit;
    plane_t                hit;
    for (int unsigned s = 0; s < Cfg.Sets; s++) begin
      set_hit[s] = enable && set_of(set) == set_index_t'(s);
    end
    for (int unsigned w = 0; w < Cfg.Ways; w++) begin
      way_hit[w] = way_of(way) == way_index_t'(w);
    end
    for (int unsigned s = 0; s < Cfg.Sets; s++) begin
      for (int unsigned w = 0; w < Cfg.Ways; w++) begin
        hit[s][w] = set_hit[s] && way_hit[w];
      end
    end
    return hit;
  endfunction

  // ===========================================================================
  // State planes
  // ===========================================================================

  plane_t               valid_q;
  plane_t               dirty_q;
  plane_t               excl_q;
  plane_t               error_q;
  plane_t               parity_q;
  plane_t [Threads-1:0] rd_q;
  plane_t [Threads-1:0] wr_q;

  plane_t               valid_d;
  plane_t               dirty_d;
  plane_t               excl_d;
  plane_t               error_d;
  plane_t               parity_d;
  plane_t [Threads-1:0] rd_d;
  plane_t [Threads-1:0] wr_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      dirty_q  <= '0;
      excl_q   <= '0;
      error_q  <= '0;
      parity_q <= '0;
      rd_q     <= '0;
      wr_q     <= '0;
    end else begin
      valid_q  <= valid_d;
      dirty_q  <= dirty_d;
      excl_q   <= excl_d;
      error_q  <= error_d;
      parity_q <= parity_d;
      rd_q     <= rd_d;
      wr_q     <= wr_d;
    end
  end

  // ===========================================================================
  // Parity check
  // ===========================================================================

  // Even parity over the whole word. The flash needs this for every line that
  // can hold W, so the same check also seals and reports any upset line.
  plane_t bad;

  always_comb begin
    bad = valid_q ^ dirty_q ^ excl_q ^ error_q ^ parity_q;
    for (int thread = 0; thread < Threads; thread++) begin
      bad = bad ^ rd_q[thread] ^ wr_q[thread];
    end
  end

  // ===========================================================================
  // Port actions
  // ===========================================================================

  localparam int unsigned KindCount = int'(UPD_UPGRADE) + 1;

  typedef logic [KindCount-1:0] kind_mask_t;

  function automatic kind_mask_t kind_bit(line_update_e kind);
    return kind_mask_t'(1) << kind;
  endfunction

  // Kinds that each port carries. Logic for any other kind is left out, and
  // an assertion holds the requesters to this table.
  function automatic kind_mask_t port_kinds(int unsigned port);
    kind_mask_t kinds;
    unique case (port)
      UpdateLd0, UpdateLd1: kinds = kind_bit(UPD_SET_READ) | kind_bit(UPD_INVALIDATE);
      UpdateSt: kinds = kind_bit(UPD_SET_WRITE);
      UpdateSnp: kinds = kind_bit(UPD_INVALIDATE) | kind_bit(UPD_DOWNGRADE);
      UpdateMshr: begin
        kinds = kind_bit(UPD_INSTALL) | kind_bit(UPD_INVALIDATE) | kind_bit(UPD_SET_WRITE);
        kinds = kinds | kind_bit(UPD_UPGRADE) | kind_bit(UPD_CLEAN);
      end
      default: kinds = kind_bit(UPD_INVALIDATE);
    endcase
    return kinds;
  endfunction

  // Each update becomes set and clear requests on the planes of its line.
  // Only the load ports may meet on a line, both with SET_READ or one of them
  // with the store's SET_WRITE, so their requests simply combine.
  logic [UpdatePorts-1:0]              port_fresh;
  logic [UpdatePorts-1:0]              port_clean;
  logic [UpdatePorts-1:0]              port_downgrade;
  logic [UpdatePorts-1:0]              port_valid;
  logic [UpdatePorts-1:0]              port_dirty;
  logic [UpdatePorts-1:0]              port_excl;
  logic [UpdatePorts-1:0][Threads-1:0] port_rd;
  logic [UpdatePorts-1:0][Threads-1:0] port_wr;

  for (genvar port = 0; port < UpdatePorts; port++) begin : gen_port
    localparam kind_mask_t Kinds = port_kinds(port);
    kind_mask_t kind;

    for (genvar index = 0; index < KindCount; index++) begin : gen_kind
      assign kind[index] = Kinds[index] && update_i[port].kind == line_update_e'(index);
    end

    assign port_fresh[port] = kind[UPD_INSTALL] || kind[UPD_INVALIDATE];
    assign port_clean[port] = kind[UPD_CLEAN] || kind[UPD_DOWNGRADE];
    assign port_downgrade[port] = kind[UPD_DOWNGRADE];
    assign port_valid[port] = kind[UPD_INSTALL];
    assign port_dirty[port] = kind[UPD_SET_WRITE] || (kind[UPD_INSTALL] && update_i[port].dirty);
    assign port_excl[port] = kind[UPD_UPGRADE] || (kind[UPD_INSTALL] && update_i[port].excl);
    assign port_rd[port] = (kind[UPD_INSTALL] || kind[UPD_SET_READ]) ? update_i[port].rd : '0;
    assign port_wr[port] = (kind[UPD_INSTALL] || kind[UPD_SET_WRITE]) ? update_i[port].wr : '0;
  end

  // ===========================================================================
  // Line decode
  // ===========================================================================

  plane_t [UpdatePorts-1:0] hit;
  plane_t                   kill_hit;

  for (genvar port = 0; port < UpdatePorts; port++) begin : gen_decode
    assign hit[port] = decode(update_valid_i[port], update_i[port].set, update_i[port].way);
  end

  assign kill_hit = decode(kill_valid_i, kill_set_i, kill_way_i);

  // ===========================================================================
  // Injection
  // ===========================================================================

  logic                   inject_here;
  set_t                   inject_set;
  way_t                   inject_way;
  plane_t                 inject_hit;
  logic   [StateBits-1:0] inject_flip;

  // The flip goes into the line of the lowest-numbered port that writes
  always_comb begin
    inject_set = '0;
    inject_way = '0;
    for (int port = UpdatePorts - 1; port >= 0; port--) begin
      if (update_valid_i[port]) begin
        inject_set = update_i[port].set;
        inject_way = update_i[port].way;
      end
    end
  end

  // The done pulse leaves a flop, so the command is still offered in the
  // cycle after the flip and must not land a second time
  logic inject_done_q;

  assign inject_here = inject_valid_i && inject_i.target == INJ_STATE && |update_valid_i &&
      !inject_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_done_q <= 1'b0;
    end else begin
      inject_done_q <= inject_here;
    end
  end

  assign inject_done_o = inject_done_q;
  assign inject_hit    = decode(inject_here, inject_set, inject_way);

  always_comb begin
    inject_flip = '0;
    for (int bit_index = 0; bit_index < StateBits; bit_index++) begin
      if ((inject_i.bits[0] && int'(inject_i.pos0) == bit_index) ||
          (inject_i.bits[1] && int'(inject_i.pos1) == bit_index)) begin
        inject_flip[bit_index] = 1'b1;
      end
    end
  end

  // Valid bit of a word that fails parity
  //
  // A dirty line is always exclusive, and an invalidation clears the valid,
  // dirty and exclusive bits together. A word that fails parity is therefore
  // taken as valid when two of the three are set, which keeps a modified line
  // valid and an invalid line invalid under any single upset, the valid bit's
  // own included. A clean line taken as invalid is dropped, which memory
  // covers. The readers also see a failing word with its error mark, so that
  // a dirty bit it may have lost is never acted on.
  plane_t valid_word;
  plane_t valid_vote;

  assign valid_vote = (valid_q & dirty_q) | (valid_q & excl_q) | (dirty_q & excl_q);
  assign valid_word = (valid_q & ~bad) | (valid_vote & bad);

  // ===========================================================================
  // Next state
  // ===========================================================================

  plane_t               fresh;
  plane_t               clean;
  plane_t               downgrade;
  plane_t               set_valid;
  plane_t               set_dirty;
  plane_t               set_excl;
  plane_t [Threads-1:0] set_rd;
  plane_t [Threads-1:0] set_wr;
  plane_t [Threads-1:0] wr_written;
  plane_t               invalidate;
  plane_t               kill_line;
  plane_t               wipe;
  plane_t               parity_sum;
  plane_t               keep;
  plane_t               drop;
  plane_t               live;

  // Each line's requests, as an AND-OR over the ports that hit it
  always_comb begin
    fresh     = '0;
    clean     = '0;
    downgrade = '0;
    set_valid = '0;
    set_dirty = '0;
    set_excl  = '0;
    set_rd    = '0;
    set_wr    = '0;
    for (int port = 0; port < UpdatePorts; port++) begin
      fresh     = fresh | (hit[port] & {$bits(plane_t) {port_fresh[port]}});
      clean     = clean | (hit[port] & {$bits(plane_t) {port_clean[port]}});
      downgrade = downgrade | (hit[port] & {$bits(plane_t) {port_downgrade[port]}});
      set_valid = set_valid | (hit[port] & {$bits(plane_t) {port_valid[port]}});
      set_dirty = set_dirty | (hit[port] & {$bits(plane_t) {port_dirty[port]}});
      set_excl  = set_excl | (hit[port] & {$bits(plane_t) {port_excl[port]}});
      for (int thread = 0; thread < Threads; thread++) begin
        set_rd[thread] = set_rd[thread] | (hit[port] & {$bits(plane_t) {port_rd[port][thread]}});
        set_wr[thread] = set_wr[thread] | (hit[port] & {$bits(plane_t) {port_wr[port][thread]}});
      end
    end
  end

  // A set wins over a clear, so an install clears the old word and writes its
  // own. A word that fails parity is marked and sealed at the next edge,
  // unless it is rewritten whole in that cycle.
  always_comb begin
    for (int thread = 0; thread < Threads; thread++) begin
      wr_written[thread] = (wr_q[thread] & ~fresh) | set_wr[thread];
    end

    // The tag kill leaves a flop a cycle after the repair check, so an
    // install of the line in the kill cycle is a new line and wins
    kill_line = kill_hit & ~set_valid;

    error_d = (error_q | bad) & ~(fresh | kill_line);

    // A rollback invalidates its W lines, but a line that failed parity keeps
    // valid with the error mark so that its data leaves poisoned. A
    // copy-pending line keeps valid and dirty, because its bank data is the
    // committed line that memory does not have yet.
    keep = '0;
    for (int slot = 0; slot < CopyKeepSlots; slot++) begin
      keep = keep | decode(copy_keep_i[slot].valid, copy_keep_i[slot].set, copy_keep_i[slot].way);
    end
    invalidate = '0;
    for (int thread = 0; thread < Threads; thread++) begin
      if (flash_i.rollback[thread]) begin
        invalidate = invalidate | (wr_written[thread] & ~error_d & ~keep);
      end
    end

    // A store hit the line before its word failed, so a store write keeps
    // the line valid, and it leaves poisoned with the error mark. An UPGRADE
    // sets exclusive only on a line that stays valid, so it loses to an
    // invalidate from another port in its cycle and to the vote.
    drop    = bad & ~valid_vote & ~set_dirty;
    live    = (valid_word & ~fresh) | set_valid | set_dirty;

    // A tag kill and the flashes override the other ports of their cycle
    wipe    = invalidate | kill_line;
    valid_d = live & ~wipe;
    dirty_d = ((dirty_q & ~(fresh | clean | drop)) | set_dirty) & ~wipe;
    excl_d  = ((excl_q & ~(fresh | downgrade | drop)) | (set_excl & live)) & ~wipe;
    for (int thread = 0; thread < Threads; thread++) begin
      if (flash_i.rollback[thread] || flash_i.commit[thread]) begin
        rd_d[thread] = '0;
        wr_d[thread] = '0;
      end else begin
        rd_d[thread] = ((rd_q[thread] & ~fresh) | set_rd[thread]) & ~wipe;
        wr_d[thread] = wr_written[thread] & ~wipe;
      end
    end

    parity_sum = valid_d ^ dirty_d ^ excl_d ^ error_d;
    for (int thread = 0; thread < Threads; thread++) begin
      parity_sum = parity_sum ^ rd_d[thread] ^ wr_d[thread];
    end
    parity_d = parity_sum;

    // Injected flips land after the parity is formed
    for (int thread = 0; thread < Threads; thread++) begin
      wr_d[thread] = wr_d[thread] ^ (inject_hit & {$bits(plane_t) {inject_flip[PosW0+thread]}});
      rd_d[thread] = rd_d[thread] ^ (inject_hit & {$bits(plane_t) {inject_flip[PosR0+thread]}});
    end
    error_d  = error_d ^ (inject_hit & {$bits(plane_t) {inject_flip[PosError]}});
    excl_d   = excl_d ^ (inject_hit & {$bits(plane_t) {inject_flip[PosExcl]}});
    dirty_d  = dirty_d ^ (inject_hit & {$bits(plane_t) {inject_flip[PosDirty]}});
    valid_d  = valid_d ^ (inject_hit & {$bits(plane_t) {inject_flip[PosValid]}});
    parity_d = parity_d ^ (inject_hit & {$bits(plane_t) {inject_flip[PosParity]}});
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  // Every word is rewritten at every edge, so the parity of the words as
  // they are written gives their check at the start of the cycle in which
  // the flops hold them
  plane_t bad_next;

  always_comb begin
    bad_next = valid_d ^ dirty_d ^ excl_d ^ error_d ^ parity_d;
    for (int thread = 0; thread < Threads; thread++) begin
      bad_next = bad_next ^ rd_d[thread] ^ wr_d[thread];
    end
  end

  // Words of the next cycle as every reader sees them, with the vote and the
  // error mark of a word written failing
  plane_t                                   vote_next;
  line_state_t [Cfg.Sets-1:0][Cfg.Ways-1:0] words_next;
  logic        [Cfg.Sets-1:0]               set_bad_next;

  assign vote_next = (valid_d & dirty_d) | (valid_d & excl_d) | (dirty_d & excl_d);

  for (genvar set = 0; set < Cfg.Sets; set++) begin : gen_next_set
    assign set_bad_next[set] = bad_next[set] != '0;

    for (genvar way = 0; way < Cfg.Ways; way++) begin : gen_next_way
      assign words_next[set][way].valid = bad_next[set][way] ? vote_next[set][way] :
          valid_d[set][way];
      assign words_next[set][way].dirty = dirty_d[set][way];
      assign words_next[set][way].excl = excl_d[set][way];
      assign words_next[set][way].error = error_d[set][way] || bad_next[set][way];
      for (genvar thread = 0; thread < Threads; thread++) begin : gen_thread
        assign words_next[set][way].rd[thread] = rd_d[thread][set][way];
        assign words_next[set][way].wr[thread] = wr_d[thread][set][way];
      end
    end
  end

  // ===========================================================================
  // Lookup reads
  // ===========================================================================

  // The words leave flops, because the tag compare of the next cycle needs
  // most of that cycle for them
  stv_txs_lookup #(
      .Cfg(Cfg)
  ) u_lookup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .words_i      (words_next),
      .set_bad_i    (set_bad_next),
      .state_set_i  (state_set_i),
      .state_o      (state_o),
      .state_error_o(state_error_o)
  );

  // ===========================================================================
  // Victim and scrub reads
  // ===========================================================================

  // Both sets arrive a cycle ahead of their use, like the lookup sets. The
  // scrubber holds its line for a cycle before it first reads the word.
  localparam int unsigned ReadVictim = 0;
  localparam int unsigned ReadScrub = 1;
  localparam int unsigned SideReads = 2;

  set_t        [SideReads-1:0]               side_set;
  line_state_t [SideReads-1:0][Cfg.Ways-1:0] side_state;
  way_index_t                                scrub_way_q;

  // Only the lookups report a failing word
  // verilator lint_off UNUSEDSIGNAL
  logic        [SideReads-1:0]               side_error;
  // verilator lint_on UNUSEDSIGNAL

  assign side_set[ReadVictim] = victim_set_i;
  assign side_set[ReadScrub]  = scrub_set_i;

  stv_txs_lookup #(
      .Cfg  (Cfg),
      .Ports(SideReads)
  ) u_side_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .words_i      (words_next),
      .set_bad_i    (set_bad_next),
      .state_set_i  (side_set),
      .state_o      (side_state),
      .state_error_o(side_error)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_way_q <= '0;
    end else begin
      scrub_way_q <= way_of(scrub_way_i);
    end
  end

  assign victim_state_o = side_state[ReadVictim];
  assign scrub_state_o  = side_state[ReadScrub][scrub_way_q];

  // ===========================================================================
  // Capacity count
  // ===========================================================================

  logic [Threads-1:0] capacity;
  logic [UpdatePorts-1:0][Threads-1:0] old_rd;
  logic [UpdatePorts-1:0][Threads-1:0] old_wr;

  always_comb begin
    for (int port = 0; port < UpdatePorts; port++) begin
      for (int thread = 0; thread < Threads; thread++) begin
        old_rd[port][thread] = rd_q[thread][set_of(update_i[port].set)][way_of(update_i[port].way)];
        old_wr[port][thread] = wr_q[thread][set_of(update_i[port].set)][way_of(update_i[port].way)];
      end
    end
  end

  stv_txs_capacity #(
      .Cfg(Cfg)
  ) u_capacity (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .update_valid_i(update_valid_i),
      .update_i      (update_i),
      .old_rd_i      (old_rd),
      .old_wr_i      (old_wr),
      .flash_i       (flash_i),
      .thread_state_i(thread_state_i),
      .capacity_o    (capacity)
  );

  // ===========================================================================
  // Signature inserts
  // ===========================================================================

  // An invalidated line takes its R bits to the signatures, so that a later
  // snoop of the line still finds the reader. The inserts leave flops a cycle
  // after their invalidation, and stv_sig drops a thread whose flash comes in
  // either of the two cycles that follow.
  //
  // A flash in the invalidation cycle has already cleared the signature when
  // the insert arrives, and a doomed thread gets no further flash before its
  // next transaction, so such an insert must be dropped here. stv_abt shows
  // the thread doomed or inactive from the cycle of its flash on, which
  // covers the flash without a path from flash_i.
  logic        [    Threads-1:0]              reader_live;
  logic        [UpdatePorts-1:0][Threads-1:0] insert_threads;
  logic        [UpdatePorts-1:0]              insert_valid;
  sig_insert_t [UpdatePorts-1:0]              insert;
  logic        [UpdatePorts-1:0]              insert_valid_q;
  sig_insert_t [UpdatePorts-1:0]              insert_q;

  always_comb begin
    for (int thread = 0; thread < Threads; thread++) begin
      reader_live[thread] = thread_state_i[thread].active && !thread_state_i[thread].doomed;
    end
    for (int port = 0; port < UpdatePorts; port++) begin
      insert_threads[port] = old_rd[port] & reader_live;
      insert_valid[port] = update_valid_i[port] && port_fresh[port] && !port_valid[port] &&
          |insert_threads[port];
      insert[port].thread = insert_threads[port];
      insert[port].addr = update_i[port].addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_valid_q <= '0;
      insert_q       <= '0;
    end else begin
      insert_valid_q <= insert_valid;
      insert_q       <= insert;
    end
  end

  assign sig_insert_valid_o = insert_valid_q;
  assign sig_insert_o       = insert_q;

  // ===========================================================================
  // Flush request
  // ===========================================================================

  // The search runs on the words of the flops, with the vote and the error
  // mark that every reader sees, so no input of the cycle reaches it. The
  // request of the next cycle takes the lower of the line named now and the
  // lowest other marked line, leaving out either one if an install, an
  // invalidation, a tag kill or an injection of this cycle reaches it. Only
  // those clear the mark of a marked line, so the request never names an
  // unmarked line and does not lapse when its line is flushed. A new mark is
  // named from the cycle after the flops first show it.
  plane_t     marked;
  plane_t     named_hit;
  plane_t     others;
  logic       others_found;
  set_index_t others_set;
  way_index_t others_way;
  logic       named_kept;
  logic       other_kept;
  logic       other_first;
  logic       flush_valid;
  set_index_t flush_set;
  way_index_t flush_way;
  logic       flush_valid_q;
  set_index_t flush_set_q;
  way_index_t flush_way_q;

  // Line reached by a port that can clear its mark
  function automatic logic line_cleared(set_index_t set, way_index_t way);
    logic cleared;
    cleared = inject_here && set_of(inject_set) == set && way_of(inject_way) == way;
    cleared = cleared || (kill_valid_i && set_of(kill_set_i) == set && way_of(kill_way_i) == way);
    for (int port = 0; port < UpdatePorts; port++) begin
      cleared = cleared || (update_valid_i[port] && port_fresh[port] &&
                            set_of(update_i[port].set) == set && way_of(update_i[port].way) == way);
    end
    return cleared;
  endfunction

  assign marked    = valid_word & (error_q | bad);
  assign named_hit = decode(flush_valid_q, set_t'(flush_set_q), way_t'(flush_way_q));
  assign others    = marked & ~named_hit;

  stv_txs_first #(
      .Cfg(Cfg)
  ) u_flush_first (
      .marked_i(others),
      .found_o (others_found),
      .set_o   (others_set),
      .way_o   (others_way)
  );

  // Two candidates at most, each kept marked
  assign named_kept = flush_valid_q && !line_cleared(flush_set_q, flush_way_q);
  assign other_kept = others_found && !line_cleared(others_set, others_way);
  assign other_first = other_kept &&
      (!named_kept || {others_set, others_way} < {flush_set_q, flush_way_q});

  assign flush_valid = named_kept || other_kept;
  assign flush_set = other_first ? others_set : flush_set_q;
  assign flush_way = other_first ? others_way : flush_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_valid_q <= 1'b0;
      flush_set_q   <= '0;
      flush_way_q   <= '0;
    end else begin
      flush_valid_q <= flush_valid;
      flush_set_q   <= flush_set;
      flush_way_q   <= flush_way;
    end
  end

  assign flush_valid_o = flush_valid_q;
  assign flush_set_o   = set_t'(flush_set_q);
  assign flush_way_o   = way_t'(flush_way_q);

  // ===========================================================================
  // Abort requests and error events
  // ===========================================================================

  // A killed line aborts each thread that had R or W on it
  logic               kill_line_valid;
  logic [Threads-1:0] kill_line_bits;
  logic [Threads-1:0] kill_abort;

  assign kill_line_valid = valid_word[set_of(kill_set_i)][way_of(kill_way_i)];

  always_comb begin
    for (int thread = 0; thread < Threads; thread++) begin
      kill_line_bits[thread] = rd_q[thread][set_of(kill_set_i)][way_of(kill_way_i)] ||
          wr_q[thread][set_of(kill_set_i)][way_of(kill_way_i)];
    end
  end

  assign kill_abort = (kill_valid_i && kill_line_valid) ? kill_line_bits : '0;

  logic                     parity_next_q;
  logic                     parity_error_q;
  logic                     parity_port_q;
  logic       [Threads-1:0] kill_abort_q;
  line_addr_t               kill_addr_q;
  logic       [Threads-1:0] capacity_q;
  seq_t       [Threads-1:0] seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_next_q  <= 1'b0;
      parity_error_q <= 1'b0;
      parity_port_q  <= 1'b0;
      kill_abort_q   <= '0;
      kill_addr_q    <= '0;
      capacity_q     <= '0;
      seq_q          <= '0;
    end else begin
      parity_next_q  <= |bad_next;
      parity_error_q <= |bad;
      parity_port_q  <= |bad_next || |bad;
      kill_abort_q   <= kill_abort;
      kill_addr_q    <= kill_addr_i;
      capacity_q     <= capacity;
      for (int thread = 0; thread < Threads; thread++) begin
        seq_q[thread] <= thread_state_i[thread].seq;
      end
    end
  end

  // A word that fails its check aborts both threads in the cycle in which
  // the flops hold it, and stv_abt turns a commit flash of that cycle into a
  // rollback. The check of the stored words, one cycle later, also reaches a
  // transaction that began in between and an upset that struck a flop.
  logic parity_abort;

  assign parity_abort   = parity_next_q || parity_error_q;

  // The port has its own copy of the two flops, because parity_error_q also
  // drives the abort requests and the locate logic and its buffer tree would
  // sit on the 10% path into stv_abt
  assign parity_error_o = parity_port_q;

  always_comb begin
    for (int thread = 0; thread < Threads; thread++) begin
      abort_valid_o[thread]     = parity_abort || kill_abort_q[thread] || capacity_q[thread];
      abort_o[thread]           = '0;
      abort_o[thread].thread    = thread_t'(thread);
      abort_o[thread].seq       = seq_q[thread];
      abort_o[thread].signature = 1'b0;
      if (parity_abort) begin
        abort_o[thread].cause = CAUSE_TXS_PARITY;
      end else if (kill_abort_q[thread]) begin
        abort_o[thread].cause      = CAUSE_ECC;
        abort_o[thread].addr_valid = 1'b1;
        abort_o[thread].addr       = kill_addr_q;
      end else begin
        abort_o[thread].cause = CAUSE_CAPACITY;
      end
    end
  end

  // ===========================================================================
  // Parity error address and event
  // ===========================================================================

  logic install_valid;

  assign install_valid = update_valid_i[UpdateMshr] && update_i[UpdateMshr].kind == UPD_INSTALL;

  stv_txs_locate #(
      .Cfg(Cfg)
  ) u_locate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bad_i             (bad),
      .parity_error_i    (parity_error_q),
      .install_valid_i   (install_valid),
      .install_set_i     (update_i[UpdateMshr].set),
      .install_way_i     (update_i[UpdateMshr].way),
      .kill_valid_i      (kill_valid_i),
      .kill_set_i        (kill_set_i),
      .kill_way_i        (kill_way_i),
      .locate_valid_o    (locate_valid_o),
      .locate_set_o      (locate_set_o),
      .locate_way_o      (locate_way_o),
      .locate_ready_i    (locate_ready_i),
      .locate_rsp_valid_i(locate_rsp_valid_i),
      .locate_addr_i     (locate_addr_i),
      .locate_tag_error_i(locate_tag_error_i),
      .err_valid_o       (err_valid_o),
      .err_o             (err_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  line_state_t [Cfg.Sets-1:0][Cfg.Ways-1:0] words;

  // State word of every line as the readers see it, from the planes
  for (genvar set = 0; set < Cfg.Sets; set++) begin : gen_word_set
    for (genvar way = 0; way < Cfg.Ways; way++) begin : gen_word_way
      assign words[set][way].valid = valid_word[set][way];
      assign words[set][way].dirty = dirty_q[set][way];
      assign words[set][way].excl  = excl_q[set][way];
      assign words[set][way].error = error_q[set][way] || bad[set][way];
      for (genvar thread = 0; thread < Threads; thread++) begin : gen_thread
        assign words[set][way].rd[thread] = rd_q[thread][set][way];
        assign words[set][way].wr[thread] = wr_q[thread][set][way];
      end
    end
  end

  plane_t               written;
  plane_t               checked;
  plane_t [Threads-1:0] wr_kept_q;

  // Lines rewritten whole by an install, an invalidation or a tag kill
  assign written = fresh | kill_line;
  assign checked = ~error_q & ~bad;

  // Interlocks keep two ports off one line, except SET_READ from both load pipes
  for (genvar first = 0; first < UpdatePorts; first++) begin : gen_port_pair
    for (genvar second = first + 1; second < UpdatePorts; second++) begin : gen_second
      if (first == UpdateLd0 && second == UpdateLd1) begin : gen_loads
        a_loads_share_reads :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (hit[first] & hit[second]) != '0 |->
            update_i[first].kind == UPD_SET_READ && update_i[second].kind == UPD_SET_READ);
      end else if (first == UpdateMshr || second == UpdateMshr) begin : gen_mshr
        localparam int unsigned Other = (first == UpdateMshr) ? second : first;
        a_upgrade_meets_invalidate :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (hit[first] & hit[second]) != '0 |->
            update_i[UpdateMshr].kind == UPD_UPGRADE && update_i[Other].kind == UPD_INVALIDATE);
      end else if (first <= UpdateLd1 && second == UpdateSt) begin : gen_load_store
        // A load's registered R update can meet the W update of a tracked
        // store of its thread
        a_read_meets_own_write :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            (hit[first] & hit[second]) != '0 |->
            update_i[first].kind == UPD_SET_READ && update_i[second].kind == UPD_SET_WRITE &&
            update_i[first].rd == update_i[second].wr);
      end else begin : gen_others
        a_one_port_per_line :
        assert property (@(posedge clk_i) disable iff (!rst_ni) (hit[first] & hit[second]) == '0);
      end
    end
  end

  for (genvar port = 0; port < UpdatePorts; port++) begin : gen_update_range
    a_update_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        update_valid_i[port] |-> int'(update_i[port].set) < Cfg.Sets &&
        int'(update_i[port].way) < Cfg.Ways);

    a_port_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni) update_valid_i[port] |-> (port_kinds(
        port
    ) & kind_bit(
        update_i[port].kind
    )) != '0);
  end

  // A store writes a valid line, or one whose word has failed since its hit
  a_store_on_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (set_dirty & ~set_valid & ~valid_word & ~error_q & ~bad) == '0);

  // A dirty line is exclusive, which the vote on a failing word relies on
  a_dirty_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_q & dirty_q & ~excl_q & checked) == '0);

  // At most one thread holds W on a line, and no bits on an invalid line
  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_q[0] & wr_q[1] & checked) == '0);

  a_no_bits_on_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((rd_q[0] | rd_q[1] | wr_q[0] | wr_q[1]) & ~valid_q & checked) == '0);

  // A W bit disappears only through a flash of its thread or a line rewrite,
  // the property that formal/abt proves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_kept_q <= '0;
    end else begin
      for (int thread = 0; thread < Threads; thread++) begin
        wr_kept_q[thread] <= (flash_i.commit[thread] || flash_i.rollback[thread] || inject_here) ?
            '0 : wr_q[thread] & ~written & checked;
      end
    end
  end

  for (genvar thread = 0; thread < Threads; thread++) begin : gen_thread_check
    a_one_flash :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(flash_i.commit[thread] && flash_i.rollback[thread]));

    a_commit_clears :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (flash_i.commit[thread] || flash_i.rollback[thread]) && !inject_here |=>
        rd_q[thread] == '0 && wr_q[thread] == '0);

    a_w_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (wr_kept_q[thread] & ~wr_q[thread]) == '0);
  end

  // Direct read of the lookup set, for the registered words only
  set_index_t  [LookupPorts-1:0]               lookup_set_q;
  line_state_t [LookupPorts-1:0][Cfg.Ways-1:0] direct_state;
  logic        [LookupPorts-1:0]               direct_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_set_q <= '0;
    end else begin
      for (int port = 0; port < LookupPorts; port++) begin
        lookup_set_q[port] <= set_of(state_set_i[port]);
      end
    end
  end

  always_comb begin
    for (int port = 0; port < LookupPorts; port++) begin
      direct_state[port] = words[lookup_set_q[port]];
      direct_error[port] = bad[lookup_set_q[port]] != '0;
    end
  end

  // A lookup that reads a bad word reports it in the same cycle
  for (genvar port = 0; port < LookupPorts; port++) begin : gen_lookup_check
    a_lookup_sees_bad :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bad[lookup_set_q[port]] != '0 |-> state_error_o[port]);

    a_lookup_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state_o[port] == direct_state[port]);

    a_lookup_error :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_error_o[port] == direct_error[port]);
  end

  a_parity_aborts_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |bad |=> &abort_valid_o);

  a_parity_port_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) parity_error_o == parity_abort);

  // A word written failing is reported in the cycle in which the flops hold
  // it, and an upset between writes one cycle later
  a_parity_reported_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |bad_next |=> &abort_valid_o);

  // An insert names readers of the line it clears, and only threads whose
  // transaction outlives the edge that sends it
  for (genvar port = 0; port < UpdatePorts; port++) begin : gen_insert_check
    a_insert_readers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        insert_valid[port] |-> (hit[port] & (rd_q[0] | rd_q[1])) != '0);

    a_insert_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        insert_valid[port] |->
        (insert[port].thread & (flash_i.commit | flash_i.rollback)) == '0);
  end

  // Victim and scrub outputs match a direct read of the flops
  set_index_t victim_set_q;
  set_index_t scrub_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_set_q <= '0;
      scrub_set_q  <= '0;
    end else begin
      victim_set_q <= set_of(victim_set_i);
      scrub_set_q  <= set_of(scrub_set_i);
    end
  end

  a_victim_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_state_o == words[victim_set_q]);

  a_scrub_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_state_o == words[scrub_set_q][scrub_way_q]);

  // Flush timing
  plane_t words_marked;
  plane_t marked_past_q;
  plane_t named_past_q;
  plane_t inject_past_q;
  plane_t first_past;
  plane_t other_past;

  for (genvar set = 0; set < Cfg.Sets; set++) begin : gen_marked_set
    for (genvar way = 0; way < Cfg.Ways; way++) begin : gen_marked_way
      assign words_marked[set][way] = words[set][way].valid && words[set][way].error;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_past_q <= '0;
      named_past_q  <= '0;
      inject_past_q <= '0;
    end else begin
      marked_past_q <= words_marked;
      inject_past_q <= inject_hit;
      named_past_q  <= decode(flush_valid_o, flush_set_o, flush_way_o);
    end
  end

  // Lowest marked line of the cycle before, and the lowest one besides the
  // line named then
  assign first_past = marked_past_q & (~marked_past_q + 1'b1);
  assign other_past = (marked_past_q & ~named_past_q) & (~(marked_past_q & ~named_past_q) + 1'b1);

  // The request names a line that the flops mark in this cycle and in the
  // one before, so no input of the current cycle is needed
  logic named_now;
  logic named_before;
  logic named_first;

  assign named_now    = words_marked[flush_set_q][flush_way_q];
  assign named_before = marked_past_q[flush_set_q][flush_way_q];
  assign named_first  = first_past[flush_set_q][flush_way_q];

  a_flush_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_o |-> named_now && named_before);

  // The lowest line marked in both cycles is named. A line that took an
  // injection may be left out for a cycle even when it keeps its mark.
  a_flush_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (first_past & words_marked & ~inject_past_q) != '0 |-> flush_valid_o && named_first);

  // The request does not pause when the line it named loses its mark
  a_flush_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (other_past & words_marked & ~inject_past_q) != '0 |-> flush_valid_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
