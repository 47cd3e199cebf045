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

    // Flash operations and thread state
    input  flash_t                      flash_i,
    input  thread_state_t [Threads-1:0] thread_state_i,
    output logic          [Threads-1:0] abort_valid_o,
    output abort_req_t    [Threads-1:0] abort_o,

    // Flush of an error-marked line
    output logic flush_valid_o,
    output set_t flush_set_o,
    output way_t flush_way_o,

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
  localparam int unsigned Lines = Cfg.Sets * Cfg.Ways;
  localparam int unsigned LineIndexBits = $clog2(Lines);

  // Bit positions of a state word, as numbered by the STATE injection target
  localparam int unsigned PosW0 = 0;
  localparam int unsigned PosR0 = 2;
  localparam int unsigned PosError = 4;
  localparam int unsigned PosExcl = 5;
  localparam int unsigned PosDirty = 6;
  localparam int unsigned PosValid = 7;
  localparam int unsigned PosParity = 8;
  localparam int unsigned StateBits = 9;

  typedef logic [LineIndexBits-1:0] line_index_t;
  typedef logic [Lines-1:0] plane_t;

  // Set and way fields are sized for the largest configuration
  // verilator lint_off UNUSEDSIGNAL
  function automatic line_index_t index_of(set_t set, way_t way);
    return line_index_t'({set[SetBits-1:0], way[WayBits-1:0]});
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // State planes
  // ===========================================================================

  // Each field of every line's state word is one bit plane, so that a flash
  // is a plane operation and parity is checked on every line in every cycle
  plane_t               valid_q;
  plane_t               dirty_q;
  plane_t               excl_q;
  plane_t               parity_q;
  plane_t               error_q;
  plane_t [Threads-1:0] rd_q;
  plane_t [Threads-1:0] wr_q;

  plane_t               valid_d;
  plane_t               dirty_d;
  plane_t               excl_d;
  plane_t               parity_d;
  plane_t               error_d;
  plane_t [Threads-1:0] rd_d;
  plane_t [Threads-1:0] wr_d;

  plane_t               bad;
  plane_t               fresh;
  plane_t               invalidate;
  plane_t               parity_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      dirty_q  <= '0;
      excl_q   <= '0;
      parity_q <= '0;
      error_q  <= '0;
      rd_q     <= '0;
      wr_q     <= '0;
    end else begin
      valid_q  <= valid_d;
      dirty_q  <= dirty_d;
      excl_q   <= excl_d;
      parity_q <= parity_d;
      error_q  <= error_d;
      rd_q     <= rd_d;
      wr_q     <= wr_d;
    end
  end

  // Even parity over the whole word
  always_comb begin
    bad = valid_q ^ dirty_q ^ excl_q ^ error_q ^ parity_q;
    for (int thread = 0; thread < Threads; thread++) begin
      bad = bad ^ rd_q[thread] ^ wr_q[thread];
    end
  end

  // ===========================================================================
  // Injection
  // ===========================================================================

  logic                        inject_here;
  line_index_t                 inject_line;
  logic        [StateBits-1:0] inject_flip;

  // The flip goes into the line of the lowest-numbered port that writes
  always_comb begin
    inject_line = '0;
    for (int port = UpdatePorts - 1; port >= 0; port--) begin
      if (update_valid_i[port]) begin
        inject_line = index_of(update_i[port].set, update_i[port].way);
      end
    end
  end

  assign inject_here   = inject_valid_i && inject_i.target == INJ_STATE && |update_valid_i;
  assign inject_done_o = inject_here;

  always_comb begin
    inject_flip = '0;
    for (int bit_index = 0; bit_index < StateBits; bit_index++) begin
      if ((inject_i.bits[0] && int'(inject_i.pos0) == bit_index) ||
          (inject_i.bits[1] && int'(inject_i.pos1) == bit_index)) begin
        inject_flip[bit_index] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Next state
  // ===========================================================================

  line_index_t [UpdatePorts-1:0] update_line;
  line_index_t                   kill_line;

  for (genvar port = 0; port < UpdatePorts; port++) begin : gen_update_line
    assign update_line[port] = index_of(update_i[port].set, update_i[port].way);
  end

  assign kill_line = index_of(kill_set_i, kill_way_i);

  // Ports first, then a tag kill, then the flashes, so that a flash overrides
  // bits set in its own cycle. A word that fails parity is marked and sealed
  // at the next edge, unless it is rewritten whole in that cycle.
  always_comb begin
    valid_d = valid_q;
    dirty_d = dirty_q;
    excl_d  = excl_q;
    rd_d    = rd_q;
    wr_d    = wr_q;
    fresh   = '0;

    for (int port = 0; port < UpdatePorts; port++) begin
      if (update_valid_i[port]) begin
        unique case (update_i[port].kind)
          UPD_SET_READ: begin
            for (int thread = 0; thread < Threads; thread++) begin
              rd_d[thread][update_line[port]] = rd_d[thread][update_line[port]] || update_i[port].rd[thread];
            end
          end
          UPD_SET_WRITE: begin
            dirty_d[update_line[port]] = 1'b1;
            for (int thread = 0; thread < Threads; thread++) begin
              wr_d[thread][update_line[port]] = wr_d[thread][update_line[port]] || update_i[port].wr[thread];
            end
          end
          UPD_CLEAN: dirty_d[update_line[port]] = 1'b0;
          UPD_DOWNGRADE: begin
            excl_d[update_line[port]]  = 1'b0;
            dirty_d[update_line[port]] = 1'b0;
          end
          UPD_INVALIDATE: begin
            valid_d[update_line[port]] = 1'b0;
            dirty_d[update_line[port]] = 1'b0;
            excl_d[update_line[port]]  = 1'b0;
            fresh[update_line[port]]   = 1'b1;
            for (int thread = 0; thread < Threads; thread++) begin
              rd_d[thread][update_line[port]] = 1'b0;
              wr_d[thread][update_line[port]] = 1'b0;
            end
          end
          // An install with W set is a victim-buffer swap, so the line comes
          // back dirty
          UPD_INSTALL: begin
            valid_d[update_line[port]] = 1'b1;
            dirty_d[update_line[port]] = |update_i[port].wr;
            excl_d[update_line[port]]  = update_i[port].excl;
            fresh[update_line[port]]   = 1'b1;
            for (int thread = 0; thread < Threads; thread++) begin
              rd_d[thread][update_line[port]] = update_i[port].rd[thread];
              wr_d[thread][update_line[port]] = update_i[port].wr[thread];
            end
          end
          UPD_UPGRADE: excl_d[update_line[port]] = 1'b1;
          default: ;
        endcase
      end
    end

    if (kill_valid_i) begin
      valid_d[kill_line] = 1'b0;
      dirty_d[kill_line] = 1'b0;
      excl_d[kill_line]  = 1'b0;
      fresh[kill_line]   = 1'b1;
      for (int thread = 0; thread < Threads; thread++) begin
        rd_d[thread][kill_line] = 1'b0;
        wr_d[thread][kill_line] = 1'b0;
      end
    end

    error_d = (error_q | bad) & ~fresh;

    // A rollback invalidates its W lines, but a line that failed parity keeps
    // valid with the error mark so that its data leaves poisoned
    invalidate = '0;
    for (int thread = 0; thread < Threads; thread++) begin
      if (flash_i.rollback[thread]) begin
        invalidate = invalidate | (wr_d[thread] & ~error_d);
      end
    end
    valid_d = valid_d & ~invalidate;
    dirty_d = dirty_d & ~invalidate;
    excl_d  = excl_d & ~invalidate;
    for (int thread = 0; thread < Threads; thread++) begin
      rd_d[thread] = rd_d[thread] & ~invalidate;
      wr_d[thread] = wr_d[thread] & ~invalidate;
      if (flash_i.rollback[thread] || flash_i.commit[thread]) begin
        rd_d[thread] = '0;
        wr_d[thread] = '0;
      end
    end

    parity_sum = valid_d ^ dirty_d ^ excl_d ^ error_d;
    for (int thread = 0; thread < Threads; thread++) begin
      parity_sum = parity_sum ^ rd_d[thread] ^ wr_d[thread];
    end
    parity_d = parity_sum;

    if (inject_here) begin
      for (int thread = 0; thread < Threads; thread++) begin
        wr_d[thread][inject_line] = wr_d[thread][inject_line] ^ inject_flip[PosW0+thread];
        rd_d[thread][inject_line] = rd_d[thread][inject_line] ^ inject_flip[PosR0+thread];
      end
      error_d[inject_line]  = error_d[inject_line] ^ inject_flip[PosError];
      excl_d[inject_line]   = excl_d[inject_line] ^ inject_flip[PosExcl];
      dirty_d[inject_line]  = dirty_d[inject_line] ^ inject_flip[PosDirty];
      valid_d[inject_line]  = valid_d[inject_line] ^ inject_flip[PosValid];
      parity_d[inject_line] = parity_d[inject_line] ^ inject_flip[PosParity];
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  function automatic line_state_t view(line_index_t line);
    line_state_t state;
    state.valid = valid_q[line];
    state.dirty = dirty_q[line];
    state.excl  = excl_q[line];
    state.error = error_q[line];
    for (int thread = 0; thread < Threads; thread++) begin
      state.rd[thread] = rd_q[thread][line];
      state.wr[thread] = wr_q[thread][line];
    end
    return state;
  endfunction

  for (genvar port = 0; port < LookupPorts; port++) begin : gen_read
    logic [Cfg.Ways-1:0] way_bad;
    for (genvar way = 0; way < Cfg.Ways; way++) begin : gen_way
      localparam way_t WayIndex = way_t'(way);
      assign state_o[port][way] = view(index_of(state_set_i[port], WayIndex));
      assign way_bad[way] = bad[index_of(state_set_i[port], WayIndex)];
    end
    assign state_error_o[port] = |way_bad;
  end

  for (genvar way = 0; way < Cfg.Ways; way++) begin : gen_victim_read
    localparam way_t WayIndex = way_t'(way);
    assign victim_state_o[way] = view(index_of(victim_set_i, WayIndex));
  end

  assign scrub_state_o = view(index_of(scrub_set_i, scrub_way_i));

  // ===========================================================================
  // Capacity count
  // ===========================================================================

  logic [Threads-1:0] capacity;
  logic [UpdatePorts-1:0][Threads-1:0] old_rd;
  logic [UpdatePorts-1:0][Threads-1:0] old_wr;

  always_comb begin
    for (int port = 0; port < UpdatePorts; port++) begin
      for (int thread = 0; thread < Threads; thread++) begin
        old_rd[port][thread] = rd_q[thread][index_of(update_i[port].set, update_i[port].way)];
        old_wr[port][thread] = wr_q[thread][index_of(update_i[port].set, update_i[port].way)];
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
  // Flush request
  // ===========================================================================

  // The lowest valid line with the error mark, found per set and then per way
  logic [Cfg.Sets-1:0]               set_marked;
  logic [Cfg.Sets-1:0][Cfg.Ways-1:0] way_marked;
  logic [ SetBits-1:0]               flush_set;
  logic [ WayBits-1:0]               flush_way;

  always_comb begin
    for (int set = 0; set < Cfg.Sets; set++) begin
      for (int way = 0; way < Cfg.Ways; way++) begin
        way_marked[set][way] = valid_q[set*Cfg.Ways+way] && error_q[set*Cfg.Ways+way];
      end
      set_marked[set] = |way_marked[set];
    end

    flush_set = '0;
    for (int set = Cfg.Sets - 1; set >= 0; set--) begin
      if (set_marked[set]) begin
        flush_set = SetBits'(set);
      end
    end

    flush_way = '0;
    for (int way = Cfg.Ways - 1; way >= 0; way--) begin
      if (way_marked[flush_set][way]) begin
        flush_way = WayBits'(way);
      end
    end
  end

  assign flush_valid_o = |set_marked;
  assign flush_set_o   = set_t'(flush_set);
  assign flush_way_o   = way_t'(flush_way);

  // ===========================================================================
  // Abort requests and error events
  // ===========================================================================

  // A killed line aborts each thread that had R or W on it
  logic               kill_line_valid;
  logic [Threads-1:0] kill_line_bits;
  logic [Threads-1:0] kill_abort;

  assign kill_line_valid = valid_q[index_of(kill_set_i, kill_way_i)];

  always_comb begin
    for (int thread = 0; thread < Threads; thread++) begin
      kill_line_bits[thread] = rd_q[thread][index_of(kill_set_i, kill_way_i)] ||
          wr_q[thread][index_of(kill_set_i, kill_way_i)];
    end
  end

  assign kill_abort = (kill_valid_i && kill_line_valid) ? kill_line_bits : '0;

  logic                     parity_error_q;
  logic       [Threads-1:0] kill_abort_q;
  line_addr_t               kill_addr_q;
  logic       [Threads-1:0] capacity_q;
  seq_t       [Threads-1:0] seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_error_q <= 1'b0;
      kill_abort_q   <= '0;
      kill_addr_q    <= '0;
      capacity_q     <= '0;
      seq_q          <= '0;
    end else begin
      parity_error_q <= |bad;
      kill_abort_q   <= kill_abort;
      kill_addr_q    <= kill_addr_i;
      capacity_q     <= capacity;
      for (int thread = 0; thread < Threads; thread++) begin
        seq_q[thread] <= thread_state_i[thread].seq;
      end
    end
  end

  always_comb begin
    for (int thread = 0; thread < Threads; thread++) begin
      abort_valid_o[thread]     = parity_error_q || kill_abort_q[thread] || capacity_q[thread];
      abort_o[thread]           = '0;
      abort_o[thread].thread    = thread_t'(thread);
      abort_o[thread].seq       = seq_q[thread];
      abort_o[thread].signature = 1'b0;
      if (parity_error_q) begin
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

  // The line address is not held here, so the event carries none
  assign err_valid_o = parity_error_q;

  always_comb begin
    err_o      = '0;
    err_o.cls  = ERR_STATE_PARITY;
    err_o.unit = UNIT_TXS;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  plane_t               written;
  plane_t               checked;
  plane_t [Threads-1:0] wr_kept_q;

  // Lines rewritten whole by an install, an invalidation or a tag kill
  always_comb begin
    written = '0;
    for (int port = 0; port < UpdatePorts; port++) begin
      if (update_valid_i[port] &&
          (update_i[port].kind == UPD_INSTALL || update_i[port].kind == UPD_INVALIDATE)) begin
        written[update_line[port]] = 1'b1;
      end
    end
    if (kill_valid_i) written[kill_line] = 1'b1;
  end

  assign checked = ~error_q & ~bad;

  // Interlocks keep two ports off one line, except SET_READ from both load pipes
  for (genvar first = 0; first < UpdatePorts; first++) begin : gen_port_pair
    for (genvar second = first + 1; second < UpdatePorts; second++) begin : gen_second
      if (first == UpdateLd0 && second == UpdateLd1) begin : gen_loads
        a_loads_share_reads :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            update_valid_i[first] && update_valid_i[second] &&
            index_of(
            update_i[first].set, update_i[first].way
        ) == index_of(
            update_i[second].set, update_i[second].way
        ) |-> update_i[first].kind == UPD_SET_READ && update_i[second].kind == UPD_SET_READ);
      end else begin : gen_others
        a_one_port_per_line :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !(update_valid_i[first] && update_valid_i[second] &&
              index_of(
            update_i[first].set, update_i[first].way
        ) == index_of(
            update_i[second].set, update_i[second].way
        )));
      end
    end
  end

  for (genvar port = 0; port < UpdatePorts; port++) begin : gen_update_range
    a_update_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        update_valid_i[port] |-> int'(update_i[port].set) < Cfg.Sets &&
        int'(update_i[port].way) < Cfg.Ways);
  end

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

  a_parity_aborts_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |bad |=> &abort_valid_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
