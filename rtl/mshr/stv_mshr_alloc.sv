// =============================================================================
// stv_mshr_alloc.sv : Miss placement decision of one cycle
// =============================================================================

module stv_mshr_alloc
  import stv_pkg::*;
  import stv_mshr_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg,
    localparam int unsigned Installs = Cfg.InstallEntries,
    localparam int unsigned InstallIndexBits = (Installs > 1) ? $clog2(Installs) : 1,
    localparam int unsigned Mshrs = Cfg.Mshrs,
    localparam int unsigned IndexBits = (Mshrs > 1) ? $clog2(Mshrs) : 1
) (
    // Misses
    input  logic      [2:0] miss_valid_i,
    input  miss_req_t [2:0] miss_i,
    output logic      [2:0] accept_o,
    input  logic      [2:0] vb_committed_i,

    // Entries, with the placements of the previous cycle applied
    input logic       [Mshrs-1:0]      valid_i,
    input logic       [Mshrs-1:0]      free_i,
    input line_addr_t [Mshrs-1:0]      addr_i,
    input logic       [Mshrs-1:0]      unsent_shared_i,
    input logic       [Mshrs-1:0]      kept_i,
    input logic       [Mshrs-1:0][2:0] room_i,
    input logic                        vb_busy_i,

    // Install entries, with the same joins applied
    input logic       [Installs-1:0]      inst_valid_i,
    input logic       [Installs-1:0]      inst_open_i,
    input line_addr_t [Installs-1:0]      inst_addr_i,
    input logic       [Installs-1:0][2:0] inst_room_i,

    // Placement
    output line_addr_t [      2:0]                       line_o,
    output logic       [      2:0]                       swap_back_o,
    output logic       [      2:0]                       new_alloc_o,
    output logic       [      2:0]                       join_mshr_o,
    output logic       [      2:0][       IndexBits-1:0] index_o,
    output logic       [      2:0]                       inst_join_o,
    output logic       [      2:0][InstallIndexBits-1:0] inst_index_o,
    output logic       [      2:0]                       group_store_o,
    output logic       [Mshrs-1:0]                       to_unique_o,

    // Transactional state
    input thread_state_t [Threads-1:0] thread_state_i,
    // Only the rollback flash is read
    // verilator lint_off UNUSEDSIGNAL
    input flash_t                      flash_i
    // verilator lint_on UNUSEDSIGNAL
);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [InstallIndexBits-1:0] install_index_t;

  // ===========================================================================
  // Lowest free MSHRs, from flops
  // ===========================================================================

  logic   [2:0] have_free;
  index_t [2:0] free_index;

  always_comb begin
    logic [Mshrs-1:0] rest;
    rest       = free_i;
    have_free  = '0;
    free_index = '0;
    for (int unsigned k = 0; k < 3; k++) begin
      for (int m = Mshrs - 1; m >= 0; m--) begin
        if (rest[m]) begin
          free_index[k] = index_t'(m);
        end
      end
      have_free[k] = |rest;
      if (|rest) begin
        rest[free_index[k]] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Line matches
  // ===========================================================================

  logic           [2:0][   Mshrs-1:0] mshr_hit;
  logic           [2:0][Installs-1:0] inst_hit;
  logic           [2:0]               mshr_any;
  logic           [2:0]               inst_any;
  logic           [2:0]               inst_open;
  logic           [2:0][         2:0] mshr_room;
  logic           [2:0][         2:0] inst_room;
  index_t         [2:0]               hit_index;
  install_index_t [2:0]               hit_inst_index;
  logic           [2:0][         2:0] same_line;
  logic           [2:0]               is_store;

  always_comb begin
    for (int unsigned p = 0; p < 3; p++) begin
      line_o[p] = line_of(miss_i[p].addr);
      is_store[p] = miss_i[p].store;
      // An abort frees the thread's speculative victim-buffer entries, so a
      // swap-back that meets one fetches the line from the fabric instead.
      // Committed entries stay until they drain or are swapped back.
      swap_back_o[p] = miss_i[p].victim_buffer && (vb_committed_i[p] ||
                       (!thread_state_i[miss_i[p].thread].doomed &&
                        !flash_i.rollback[miss_i[p].thread]));
    end

    for (int unsigned p = 0; p < 3; p++) begin
      hit_index[p]      = '0;
      hit_inst_index[p] = '0;
      mshr_room[p]      = '0;
      inst_room[p]      = '0;
      inst_open[p]      = 1'b0;
      for (int unsigned m = 0; m < Mshrs; m++) begin
        mshr_hit[p][m] = valid_i[m] && addr_i[m] == line_o[p];
        if (mshr_hit[p][m]) begin
          hit_index[p] |= index_t'(m);
          if (!kept_i[m]) begin
            mshr_room[p] |= room_i[m];
          end
        end
      end
      for (int unsigned e = 0; e < Installs; e++) begin
        inst_hit[p][e] = inst_valid_i[e] && inst_addr_i[e] == line_o[p];
        if (inst_hit[p][e]) begin
          hit_inst_index[p] |= install_index_t'(e);
          if (inst_open_i[e]) begin
            inst_open[p] = 1'b1;
            inst_room[p] |= inst_room_i[e];
          end
        end
      end
      mshr_any[p] = |mshr_hit[p];
      inst_any[p] = |inst_hit[p];
      for (int unsigned q = 0; q < 3; q++) begin
        same_line[p][q] = q < p && line_o[q] == line_o[p];
      end
    end
  end

  // ===========================================================================
  // Ports in order
  // ===========================================================================

  // Each port sees the earlier ports of the cycle: a line an earlier port
  // placed in a new MSHR is joined there, the loads that joined an entry
  // before take its room, and the free MSHRs go in port order.
  always_comb begin
    accept_o      = '0;
    new_alloc_o   = '0;
    join_mshr_o   = '0;
    inst_join_o   = '0;
    index_o       = '0;
    inst_index_o  = '0;
    group_store_o = '0;
    to_unique_o   = '0;

    for (int unsigned p = 0; p < 3; p++) begin
      logic        follow;
      int unsigned leader;
      int unsigned loads_before;
      int unsigned inst_loads_before;
      int unsigned new_before;
      logic        vb_taken;

      follow            = 1'b0;
      leader            = 0;
      loads_before      = 0;
      inst_loads_before = 0;
      new_before        = 0;
      vb_taken          = vb_busy_i;
      for (int unsigned q = 0; q < p; q++) begin
        if (!follow && accept_o[q] && same_line[p][q]) begin
          follow = 1'b1;
          leader = q;
        end
        if (join_mshr_o[q] && !is_store[q] && same_line[p][q]) begin
          loads_before++;
        end
        if (inst_join_o[q] && !is_store[q] && same_line[p][q]) begin
          inst_loads_before++;
        end
        if (new_alloc_o[q]) begin
          new_before++;
          vb_taken |= swap_back_o[q];
        end
      end

      if (miss_valid_i[p]) begin
        if (follow && new_alloc_o[leader]) begin
          accept_o[p]    = 1'b1;
          join_mshr_o[p] = 1'b1;
          index_o[p]     = index_o[leader];
          if (is_store[p]) begin
            group_store_o[leader] = 1'b1;
          end
        end else if (mshr_any[p]) begin
          index_o[p] = hit_index[p];
          if (is_store[p]) begin
            accept_o[p]    = 1'b1;
            join_mshr_o[p] = 1'b1;
            to_unique_o |= mshr_hit[p] & unsent_shared_i;
          end else if (mshr_room[p][loads_before]) begin
            accept_o[p]    = 1'b1;
            join_mshr_o[p] = 1'b1;
          end
        end else if (inst_any[p]) begin
          // Once installed, an entry only finishes its wakes, and a miss to
          // its line is replayed
          inst_index_o[p] = hit_inst_index[p];
          if (is_store[p] ? inst_open[p] : inst_room[p][inst_loads_before]) begin
            accept_o[p]    = 1'b1;
            inst_join_o[p] = 1'b1;
          end
        end else if (have_free[new_before] && !(swap_back_o[p] && vb_taken)) begin
          accept_o[p]      = 1'b1;
          new_alloc_o[p]   = 1'b1;
          index_o[p]       = free_index[new_before];
          group_store_o[p] = is_store[p];
        end
      end
    end
  end

endmodule
