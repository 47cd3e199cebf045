// =============================================================================
// stv_mshr_wake.sv : Wakes and acknowledgements of installed lines
// =============================================================================

module stv_mshr_wake
  import stv_pkg::*;
  import stv_mshr_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg,
    localparam int unsigned Installs = Cfg.InstallEntries,
    localparam int unsigned Targets = Cfg.MshrTargets,
    localparam int unsigned InstallIndexBits = (Installs > 1) ? $clog2(Installs) : 1,
    localparam int unsigned TargetIndexBits = $clog2(Targets)
) (
    input logic clk_i,
    input logic rst_ni,

    // Install buffer entries
    input logic       [Installs-1:0]               valid_i,
    input logic       [Installs-1:0]               installed_i,
    // Only the address, id, generation, way and flags are read
    // verilator lint_off UNUSEDSIGNAL
    input install_t   [Installs-1:0]               rec_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [Installs-1:0][ Targets-1:0] target_valid_i,
    input target_t    [Installs-1:0][ Targets-1:0] target_i,
    input logic       [Installs-1:0][Installs-1:0] older_i,
    input logic       [Installs-1:0]               ack_pend_i,
    // Entries with a store to wake from the next cycle on, and their lines
    input logic       [Installs-1:0]               store_next_i,
    input line_addr_t [Installs-1:0]               store_next_line_i,

    // Wakes to the load pipes
    output logic       [1:0]                       wake_valid_o,
    output load_wake_t [1:0]                       wake_o,
    input  logic       [1:0]                       wake_ready_i,
    output logic       [1:0]                       wake_taken_o,
    output logic       [1:0][InstallIndexBits-1:0] wake_taken_entry_o,
    output logic       [1:0][ TargetIndexBits-1:0] wake_taken_target_o,
    output logic       [1:0]                       wake_hold_o,
    output logic       [1:0][InstallIndexBits-1:0] wake_hold_entry_o,

    // Completion acknowledgements
    output logic                            ack_valid_o,
    output fab_req_t                        ack_o,
    input  logic                            ack_ready_i,
    output logic     [InstallIndexBits-1:0] ack_entry_o,
    output logic                            keep_done_o,
    output fab_id_t                         keep_done_id_o,
    output way_t                            keep_done_way_o,

    // Store wakes
    output logic       [Installs-1:0] store_ready_o,
    output logic                      store_wake_o,
    output line_addr_t                store_line_o
);

  typedef logic [InstallIndexBits-1:0] entry_t;
  typedef logic [TargetIndexBits-1:0] target_index_t;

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

  function automatic entry_t first_of(logic [Installs-1:0] mask);
    entry_t index;
    index = '0;
    for (int e = Installs - 1; e >= 0; e--) begin
      if (mask[e]) begin
        index = entry_t'(e);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Wakes
  // ===========================================================================


  logic          [1:0] wake_hold_q;
  load_wake_t    [1:0] wake_hold_data_q;
  entry_t        [1:0] wake_hold_entry_q;
  target_index_t [1:0] wake_hold_target_q;
  logic          [1:0] wake_pick;
  entry_t        [1:0] wake_entry;
  target_index_t [1:0] wake_target;
  load_wake_t    [1:0] wake_new;

  // Each entry picks its own target while the oldest entry is chosen, so
  // that the two choices do not follow each other on the way to the port
  always_comb begin
    for (int unsigned port = 0; port < 2; port++) begin
      logic          [Installs-1:0] has_target;
      target_index_t [Installs-1:0] entry_target;
      load_wake_t    [Installs-1:0] entry_wake;
      entry_t                       entry;
      for (int unsigned e = 0; e < Installs; e++) begin
        has_target[e]   = 1'b0;
        entry_target[e] = '0;
        for (int t = Targets - 1; t >= 0; t--) begin
          if (target_valid_i[e][t] && target_i[e][t].port == 1'(port)) begin
            has_target[e]   = valid_i[e] && installed_i[e];
            entry_target[e] = target_index_t'(t);
          end
        end
        entry_wake[e].thread  = target_i[e][entry_target[e]].thread;
        entry_wake[e].id      = target_i[e][entry_target[e]].id;
        entry_wake[e].addr    = {rec_i[e].addr, target_i[e][entry_target[e]].offset};
        entry_wake[e].size    = target_i[e][entry_target[e]].size;
        entry_wake[e].tracked = target_i[e][entry_target[e]].tracked;
        entry_wake[e].seq     = target_i[e][entry_target[e]].seq;
        entry_wake[e].error   = rec_i[e].error;
      end
      entry              = first_of(oldest(has_target, older_i));
      wake_pick[port]    = |has_target;
      wake_entry[port]   = entry;
      wake_target[port]  = entry_target[entry];
      wake_new[port]     = entry_wake[entry];
      wake_valid_o[port] = wake_hold_q[port] || wake_pick[port];
      wake_o[port]       = wake_hold_q[port] ? wake_hold_data_q[port] : wake_new[port];
    end
  end

  logic          [1:0] wake_taken;
  entry_t        [1:0] wake_taken_entry;
  target_index_t [1:0] wake_taken_target;

  always_comb begin
    for (int unsigned port = 0; port < 2; port++) begin
      wake_taken[port]        = wake_valid_o[port] && wake_ready_i[port];
      wake_taken_entry[port]  = wake_hold_q[port] ? wake_hold_entry_q[port] : wake_entry[port];
      wake_taken_target[port] = wake_hold_q[port] ? wake_hold_target_q[port] : wake_target[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_hold_q        <= '0;
      wake_hold_data_q   <= '0;
      wake_hold_entry_q  <= '0;
      wake_hold_target_q <= '0;
    end else begin
      for (int unsigned port = 0; port < 2; port++) begin
        if (wake_valid_o[port] && !wake_ready_i[port] && !wake_hold_q[port]) begin
          wake_hold_q[port]        <= 1'b1;
          wake_hold_data_q[port]   <= wake_new[port];
          wake_hold_entry_q[port]  <= wake_entry[port];
          wake_hold_target_q[port] <= wake_target[port];
        end else if (wake_taken[port]) begin
          wake_hold_q[port] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Completion acknowledgements and store wakes
  // ===========================================================================

  logic   [Installs-1:0] ack_candidates;
  entry_t                ack_entry;

  always_comb begin
    for (int unsigned e = 0; e < Installs; e++) begin
      ack_candidates[e] = valid_i[e] && installed_i[e] && ack_pend_i[e];
    end
  end

  // An offered acknowledgement stays with its entry until it is taken,
  // even when an older entry finishes its install meanwhile
  logic   ack_hold_q;
  entry_t ack_hold_entry_q;

  assign ack_entry   = ack_hold_q ? ack_hold_entry_q : first_of(oldest(ack_candidates, older_i));
  assign ack_valid_o = |ack_candidates;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_hold_q       <= 1'b0;
      ack_hold_entry_q <= '0;
    end else begin
      ack_hold_q       <= ack_valid_o && !ack_ready_i;
      ack_hold_entry_q <= ack_entry;
    end
  end

  always_comb begin
    ack_o      = '0;
    ack_o.op   = REQ_COMP_ACK;
    ack_o.id   = rec_i[ack_entry].id;
    ack_o.gen  = rec_i[ack_entry].gen;
    ack_o.addr = rec_i[ack_entry].addr;
  end

  // The MSHR kept for an upgrade hears of its COMP_ACK from flops, a cycle
  // after the acknowledgement is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_done_o     <= 1'b0;
      keep_done_id_o  <= '0;
      keep_done_way_o <= '0;
    end else begin
      keep_done_o <= ack_valid_o && ack_ready_i && rec_i[ack_entry].keep;
      if (ack_valid_o && ack_ready_i) begin
        keep_done_id_o  <= rec_i[ack_entry].id;
        keep_done_way_o <= rec_i[ack_entry].way;
      end
    end
  end

  // One store wake per cycle, so that every wake names exactly one line. The
  // choice is made a cycle ahead from the next state of the entries, so the
  // registered wake leaves in the first cycle of the entry's end.
  logic       store_wake_q;
  entry_t     store_entry_q;
  line_addr_t store_line_q;
  entry_t     store_next_entry;

  assign store_next_entry = first_of(store_next_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_wake_q  <= 1'b0;
      store_entry_q <= '0;
      store_line_q  <= '0;
    end else begin
      store_wake_q <= |store_next_i;
      if (|store_next_i) begin
        store_entry_q <= store_next_entry;
        store_line_q  <= store_next_line_i[store_next_entry];
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < Installs; e++) begin
      store_ready_o[e] = store_wake_q && store_entry_q == entry_t'(e);
    end
  end

  assign store_wake_o        = store_wake_q;
  assign store_line_o        = store_line_q;

  assign wake_taken_o        = wake_taken;
  assign wake_taken_entry_o  = wake_taken_entry;
  assign wake_taken_target_o = wake_taken_target;
  assign wake_hold_o         = wake_hold_q;
  assign wake_hold_entry_o   = wake_hold_entry_q;
  assign ack_entry_o         = ack_entry;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_wake_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_valid_o[0] && !wake_ready_i[0] |=> wake_valid_o[0] && $stable(
      wake_o[0]
  ));

  a_wake_stable_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_valid_o[1] && !wake_ready_i[1] |=> wake_valid_o[1] && $stable(
      wake_o[1]
  ));

  a_ack_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
      ack_o
  ));

  a_store_wake_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_wake_o |-> valid_i[store_entry_q] && installed_i[store_entry_q] &&
      rec_i[store_entry_q].addr == store_line_q);

  a_ack_after_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_valid_o |-> installed_i[ack_entry]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
