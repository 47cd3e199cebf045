// =============================================================================
// stv_txs_lookup.sv : Registered state-word reads by set
// =============================================================================

module stv_txs_lookup
  import stv_pkg::*;
#(
    parameter stv_cfg_t    Cfg   = StvDefaultCfg,
    parameter int unsigned Ports = LookupPorts
) (
    input logic clk_i,
    input logic rst_ni,

    // State words and their parity check
    input line_state_t [Cfg.Sets-1:0][Cfg.Ways-1:0] words_i,
    input logic        [Cfg.Sets-1:0][Cfg.Ways-1:0] bad_i,

    // Line state updates of this cycle
    input logic [UpdatePorts-1:0] update_valid_i,
    input logic [UpdatePorts-1:0] port_fresh_i,
    input logic [UpdatePorts-1:0] port_clean_i,
    input logic [UpdatePorts-1:0] port_downgrade_i,
    input logic [UpdatePorts-1:0] port_valid_i,
    input logic [UpdatePorts-1:0] port_dirty_i,
    input logic [UpdatePorts-1:0] port_excl_i,
    input logic [UpdatePorts-1:0][Threads-1:0] port_rd_i,
    input logic [UpdatePorts-1:0][Threads-1:0] port_wr_i,

    // Only the set and way of an update are compared here
    // verilator lint_off UNUSEDSIGNAL
    input line_update_t [UpdatePorts-1:0] update_i,
    // verilator lint_on UNUSEDSIGNAL

    // Tag kill, flashes and injected flip of this cycle
    input logic                            kill_valid_i,
    input set_t                            kill_set_i,
    input way_t                            kill_way_i,
    input flash_t                          flash_i,
    input copy_keep_t  [CopyKeepSlots-1:0] copy_keep_i,
    input logic                            inject_valid_i,
    input set_t                            inject_set_i,
    input way_t                            inject_way_i,
    input line_state_t                     inject_mask_i,
    input logic                            inject_odd_i,

    // State word reads
    input  set_t        [Ports-1:0]               state_set_i,
    output line_state_t [Ports-1:0][Cfg.Ways-1:0] state_o,
    output logic        [Ports-1:0]               state_error_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned WayBits = way_bits(Cfg);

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

  // ===========================================================================
  // Replay of one line
  // ===========================================================================

  // The read set arrives one cycle ahead of its use. Its words are read from
  // the flops then and registered, and the writes of that cycle to the set are
  // replayed on the registered words by a copy of the next-state equations.
  typedef struct packed {
    logic               fresh;
    logic               clean;
    logic               downgrade;
    logic               valid;
    logic               dirty;
    logic               excl;
    logic [Threads-1:0] rd;
    logic [Threads-1:0] wr;
    logic               kill;
    logic               keep;
  } line_edit_t;

  // A failing word is taken as valid when two of its valid, dirty and
  // exclusive bits are set, and shows its error mark, as in stv_txs
  function automatic logic vote(logic valid, logic dirty, logic excl);
    return (valid && dirty) || (valid && excl) || (dirty && excl);
  endfunction

  typedef struct packed {
    logic valid;
    logic dirty;
    logic excl;
  } line_fields_t;

  function automatic line_fields_t flip_fields(line_fields_t fields, line_fields_t flip,
                                               logic flip_odd);
    line_fields_t flipped;
    flipped = fields ^ flip;
    if (flip_odd) begin
      flipped.valid = vote(flipped.valid, flipped.dirty, flipped.excl);
    end
    return flipped;
  endfunction

  function automatic line_state_t replay(line_state_t old, logic old_bad, line_edit_t edit,
                                         flash_t flash, line_state_t flip, logic flip_odd);
    line_state_t               word;
    logic        [Threads-1:0] line_written;
    logic                      line_invalidate;
    logic                      line_wipe;
    logic                      line_drop;
    logic                      line_live;
    line_fields_t              kept;
    line_fields_t              wiped;
    line_fields_t              flip_bits;

    word = '0;
    line_written = (old.wr & {Threads{~edit.fresh}}) | edit.wr;
    word.error = (old.error | old_bad) & ~(edit.fresh | edit.kill);

    line_invalidate = 1'b0;
    for (int thread = 0; thread < Threads; thread++) begin
      if (flash.rollback[thread]) begin
        line_invalidate = line_invalidate | (line_written[thread] & ~word.error & ~edit.keep);
      end
    end

    // The valid bit of the old word is already the vote of a failing word.
    // The wipe of a rollback arrives last, so the valid, dirty and exclusive
    // bits are formed with their flip and vote for a kept and a wiped line,
    // and the wipe only selects between the two.
    line_wipe = line_invalidate | edit.kill;
    line_drop = old_bad & ~old.valid & ~edit.dirty;
    line_live = (old.valid & ~edit.fresh) | edit.valid | edit.dirty;
    kept.valid = line_live;
    kept.dirty = (old.dirty & ~(edit.fresh | edit.clean | line_drop)) | edit.dirty;
    kept.excl = (old.excl & ~(edit.fresh | edit.downgrade | line_drop)) | (edit.excl & line_live);
    flip_bits = '{valid: flip.valid, dirty: flip.dirty, excl: flip.excl};
    kept = flip_fields(kept, flip_bits, flip_odd);
    wiped = flip_fields('0, flip_bits, flip_odd);
    word.valid = line_wipe ? wiped.valid : kept.valid;
    word.dirty = line_wipe ? wiped.dirty : kept.dirty;
    word.excl = line_wipe ? wiped.excl : kept.excl;

    for (int thread = 0; thread < Threads; thread++) begin
      if (flash.rollback[thread] || flash.commit[thread]) begin
        word.rd[thread] = 1'b0;
        word.wr[thread] = 1'b0;
      end else begin
        word.rd[thread] = ((old.rd[thread] & ~edit.fresh) | edit.rd[thread]) & ~line_wipe;
        word.wr[thread] = line_written[thread] & ~line_wipe;
      end
    end

    word.rd = word.rd ^ flip.rd;
    word.wr = word.wr ^ flip.wr;
    word.error = (word.error ^ flip.error) | flip_odd;
    return word;
  endfunction

  // ===========================================================================
  // Shared registers
  // ===========================================================================

  flash_t read_flash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_flash_q <= '0;
    end else begin
      read_flash_q <= flash_i;
    end
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  for (genvar port = 0; port < Ports; port++) begin : gen_read
    set_index_t                    set;
    logic        [UpdatePorts-1:0] update_here;
    logic                          kill_here;
    logic                          inject_set_here;
    line_state_t [   Cfg.Ways-1:0] read_word;
    line_edit_t  [   Cfg.Ways-1:0] read_edit;
    line_state_t [   Cfg.Ways-1:0] word_q;
    logic        [   Cfg.Ways-1:0] bad_q;
    line_edit_t  [   Cfg.Ways-1:0] edit_q;
    line_state_t [   Cfg.Ways-1:0] read_flip;
    logic        [   Cfg.Ways-1:0] read_flip_odd;
    line_state_t [   Cfg.Ways-1:0] flip_q;
    logic        [   Cfg.Ways-1:0] flip_odd_q;

    assign set = set_of(state_set_i[port]);

    // Writes of this cycle to the set are found by compare, to keep the late
    // update fields off a read of the decoded planes
    for (genvar update = 0; update < UpdatePorts; update++) begin : gen_update
      assign update_here[update] = update_valid_i[update] && set_of(update_i[update].set) == set;
    end

    assign kill_here       = kill_valid_i && set_of(kill_set_i) == set;
    assign inject_set_here = inject_valid_i && set_of(inject_set_i) == set;

    assign read_word       = words_i[set];

    for (genvar way = 0; way < Cfg.Ways; way++) begin : gen_way
      localparam way_index_t WayIndex = way_index_t'(way);
      logic inject_here;

      // The flip is kept per way, to keep its fanout off the replay
      assign inject_here = inject_set_here && way_of(inject_way_i) == WayIndex;
      assign read_flip[way] = inject_here ? inject_mask_i : '0;
      assign read_flip_odd[way] = inject_here && inject_odd_i;

      always_comb begin
        read_edit[way] = '0;
        for (int update = 0; update < UpdatePorts; update++) begin
          if (update_here[update] && way_of(update_i[update].way) == WayIndex) begin
            read_edit[way].fresh     = read_edit[way].fresh | port_fresh_i[update];
            read_edit[way].clean     = read_edit[way].clean | port_clean_i[update];
            read_edit[way].downgrade = read_edit[way].downgrade | port_downgrade_i[update];
            read_edit[way].valid     = read_edit[way].valid | port_valid_i[update];
            read_edit[way].dirty     = read_edit[way].dirty | port_dirty_i[update];
            read_edit[way].excl      = read_edit[way].excl | port_excl_i[update];
            read_edit[way].rd        = read_edit[way].rd | port_rd_i[update];
            read_edit[way].wr        = read_edit[way].wr | port_wr_i[update];
          end
        end
        read_edit[way].kill = kill_here && way_of(kill_way_i) == WayIndex && !read_edit[way].valid;
        for (int slot = 0; slot < CopyKeepSlots; slot++) begin
          if (copy_keep_i[slot].valid && set_of(
                  copy_keep_i[slot].set
              ) == set && way_of(
                  copy_keep_i[slot].way
              ) == WayIndex) begin
            read_edit[way].keep = 1'b1;
          end
        end
      end
    end

    // Registered words, reset like the planes they copy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        word_q     <= '0;
        bad_q      <= '0;
        edit_q     <= '0;
        flip_q     <= '0;
        flip_odd_q <= '0;
      end else begin
        word_q     <= read_word;
        bad_q      <= bad_i[set];
        edit_q     <= read_edit;
        flip_q     <= read_flip;
        flip_odd_q <= read_flip_odd;
      end
    end

    // Every edge rewrites the parity of every line, so a stored word fails its
    // check only when an odd flip was injected into it at the last edge
    for (genvar way = 0; way < Cfg.Ways; way++) begin : gen_replay
      assign state_o[port][way] = replay(
          word_q[way], bad_q[way], edit_q[way], read_flash_q, flip_q[way], flip_odd_q[way]
      );
    end

    assign state_error_o[port] = |flip_odd_q;
  end

endmodule
