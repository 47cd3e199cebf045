// =============================================================================
// stv_mshr_alloc.sv : Miss allocation, joins and target lists
// =============================================================================

module stv_mshr_alloc
  import stv_pkg::*;
  import stv_mshr_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg,
    localparam int unsigned Installs = Cfg.InstallEntries,
    localparam int unsigned Targets = Cfg.MshrTargets,
    localparam int unsigned InstallIndexBits = (Installs > 1) ? $clog2(Installs) : 1,
    localparam int unsigned Mshrs = Cfg.Mshrs,
    localparam int unsigned IndexBits = (Mshrs > 1) ? $clog2(Mshrs) : 1
) (
    // Misses
    input  logic      [2:0] miss_valid_i,
    input  miss_req_t [2:0] miss_i,
    output logic      [2:0] miss_accept_o,
    input  logic      [2:0] vb_committed_i,

    // Entries
    input logic       [Mshrs-1:0]              valid_i,
    input logic       [Mshrs-1:0]              free_i,
    input line_addr_t [Mshrs-1:0]              addr_i,
    input logic       [Mshrs-1:0]              unsent_shared_i,
    input logic       [Mshrs-1:0]              kept_i,
    input logic                                vb_busy_i,
    input logic       [Mshrs-1:0][Targets-1:0] target_valid_i,
    input target_t    [Mshrs-1:0][Targets-1:0] target_i,
    input logic       [Mshrs-1:0]              store_i,

    // Install entries seen by misses
    input  logic       [Installs-1:0]                       inst_valid_i,
    input  logic       [Installs-1:0]                       inst_open_i,
    input  line_addr_t [Installs-1:0]                       inst_addr_i,
    input  logic       [Installs-1:0][         Targets-1:0] inst_target_valid_i,
    output logic       [         2:0]                       inst_join_o,
    output logic       [         2:0][InstallIndexBits-1:0] inst_join_index_o,
    output target_t    [         2:0]                       join_target_o,

    // Placement
    output line_addr_t [      2:0]                line_o,
    output logic       [      2:0]                swap_back_o,
    output logic       [      2:0]                new_alloc_o,
    output logic       [      2:0][IndexBits-1:0] new_index_o,
    output logic       [      2:0]                group_store_o,
    output logic       [Mshrs-1:0]                to_unique_o,
    output logic       [Mshrs-1:0][  Targets-1:0] target_valid_next_o,
    output target_t    [Mshrs-1:0][  Targets-1:0] target_next_o,
    output logic       [Mshrs-1:0]                store_next_o,

    // Transactional state
    input thread_state_t [Threads-1:0] thread_state_i,
    // Only the rollback flash is read
    // verilator lint_off UNUSEDSIGNAL
    input flash_t                      flash_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned CountBits = $clog2(Targets + 1);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [InstallIndexBits-1:0] install_index_t;

  logic   [2:0]               join_mshr;
  index_t [2:0]               join_index;
  logic   [2:0][   Mshrs-1:0] mshr_hit;
  logic   [2:0][Installs-1:0] inst_hit;

  function automatic count_t target_count(logic [Targets-1:0] targets);
    count_t count;
    count = '0;
    for (int unsigned t = 0; t < Targets; t++) begin
      count += count_t'(targets[t]);
    end
    return count;
  endfunction

  always_comb begin
    logic [   Mshrs-1:0] free_left;
    logic [   Mshrs-1:0] joins_load;
    logic [Installs-1:0] inst_joins_load;
    logic                vb_taken;

    free_left         = '0;
    joins_load        = '0;
    inst_joins_load   = '0;
    vb_taken          = vb_busy_i;
    miss_accept_o     = '0;
    new_alloc_o       = '0;
    join_mshr         = '0;
    join_index        = '0;
    new_index_o       = '0;
    inst_join_o       = '0;
    inst_join_index_o = '0;
    group_store_o     = '0;
    to_unique_o       = '0;

    for (int unsigned m = 0; m < Mshrs; m++) begin
      free_left[m] = free_i[m];
    end

    for (int unsigned p = 0; p < 3; p++) begin
      line_o[p] = line_of(miss_i[p].addr);
      // An abort frees the thread's speculative victim-buffer entries, so a
      // swap-back that meets one fetches the line_o from the fabric instead.
      // Committed entries stay until they drain or are swapped back.
      swap_back_o[p] = miss_i[p].victim_buffer && (vb_committed_i[p] ||
                     (!thread_state_i[miss_i[p].thread].doomed &&
                      !flash_i.rollback[miss_i[p].thread]));
      join_target_o[p] = miss_target(miss_i[p]);
      for (int unsigned m = 0; m < Mshrs; m++) begin
        mshr_hit[p][m] = valid_i[m] && addr_i[m] == line_o[p];
      end
      for (int unsigned e = 0; e < Installs; e++) begin
        inst_hit[p][e] = inst_valid_i[e] && inst_addr_i[e] == line_o[p];
      end
    end

    for (int unsigned p = 0; p < 3; p++) begin
      logic follow;
      logic is_store;
      int unsigned leader;

      follow   = 1'b0;
      leader   = 0;
      is_store = miss_i[p].store;

      // An earlier port of this cycle already placed the same line_o
      for (int unsigned q = 0; q < p; q++) begin
        if (!follow && miss_valid_i[q] && miss_accept_o[q] && line_o[q] == line_o[p]) begin
          follow = 1'b1;
          leader = q;
        end
      end

      if (miss_valid_i[p]) begin
        if (follow && new_alloc_o[leader]) begin
          // Share the MSHR allocated this cycle
          miss_accept_o[p] = 1'b1;
          join_mshr[p] = 1'b1;
          join_index[p] = new_index_o[leader];
          if (is_store) begin
            group_store_o[leader] = 1'b1;
          end
        end else if (|mshr_hit[p]) begin
          for (int unsigned m = 0; m < Mshrs; m++) begin
            if (mshr_hit[p][m]) begin
              join_index[p] = index_t'(m);
            end
          end
          if (is_store) begin
            miss_accept_o[p] = 1'b1;
            join_mshr[p] = 1'b1;
            if (unsent_shared_i[join_index[p]]) begin
              to_unique_o[join_index[p]] = 1'b1;
            end
          end else if (!kept_i[join_index[p]] && 32'(target_count(
                  target_valid_i[join_index[p]]
              )) + 32'(joins_load[join_index[p]]) < Targets) begin
            miss_accept_o[p]          = 1'b1;
            join_mshr[p]              = 1'b1;
            joins_load[join_index[p]] = 1'b1;
          end
        end else if (|inst_hit[p]) begin
          for (int unsigned e = 0; e < Installs; e++) begin
            if (inst_hit[p][e]) begin
              inst_join_index_o[p] = install_index_t'(e);
            end
          end
          // Once installed, an entry only finishes its wakes, and a miss to its
          // line_o is replayed
          if (inst_open_i[inst_join_index_o[p]] && (is_store || 32'(target_count(
                  inst_target_valid_i[inst_join_index_o[p]]
              )) + 32'(inst_joins_load[inst_join_index_o[p]]) < Targets)) begin
            miss_accept_o[p] = 1'b1;
            inst_join_o[p]   = 1'b1;
            if (!is_store) begin
              inst_joins_load[inst_join_index_o[p]] = 1'b1;
            end
          end
        end else if (|free_left && !(swap_back_o[p] && vb_taken)) begin
          for (int m = Mshrs - 1; m >= 0; m--) begin
            if (free_left[m]) begin
              new_index_o[p] = index_t'(m);
            end
          end
          free_left[new_index_o[p]] = 1'b0;
          miss_accept_o[p]          = 1'b1;
          new_alloc_o[p]            = 1'b1;
          group_store_o[p]          = is_store;
          if (swap_back_o[p]) begin
            vb_taken = 1'b1;
          end
        end
      end
    end
  end


  // ===========================================================================
  // Targets, with this cycle's joins and rollbacks applied
  // ===========================================================================

  always_comb begin
    target_valid_next_o = target_valid_i;
    target_next_o       = target_i;
    store_next_o        = store_i;

    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (!valid_i[m]) begin
        target_valid_next_o[m] = '0;
        store_next_o[m]        = 1'b0;
      end
      for (int unsigned t = 0; t < Targets; t++) begin
        if (flash_i.rollback[target_i[m][t].thread]) begin
          target_next_o[m][t].tracked = 1'b0;
        end
      end
    end

    for (int unsigned p = 0; p < 3; p++) begin
      index_t dest;
      logic   placed;
      dest   = new_alloc_o[p] ? new_index_o[p] : join_index[p];
      placed = 1'b0;
      if (new_alloc_o[p] || join_mshr[p]) begin
        if (miss_i[p].store) begin
          store_next_o[dest] = 1'b1;
        end else begin
          for (int unsigned t = 0; t < Targets; t++) begin
            if (!placed && !target_valid_next_o[dest][t]) begin
              placed                       = 1'b1;
              target_valid_next_o[dest][t] = 1'b1;
              target_next_o[dest][t]       = join_target_o[p];
              if (flash_i.rollback[miss_i[p].thread]) begin
                target_next_o[dest][t].tracked = 1'b0;
              end
            end
          end
        end
      end
    end
  end

endmodule
