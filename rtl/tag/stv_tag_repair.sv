// =============================================================================
// stv_tag_repair.sv : Tag parity repair from a good copy
// =============================================================================

module stv_tag_repair
  import stv_pkg::*;
#(
    parameter stv_cfg_t    Cfg       = StvDefaultCfg,
    parameter int unsigned Copies    = 4,
    parameter int unsigned EntryBits = 33
) (
    input logic clk_i,
    input logic rst_ni,

    // Parity errors seen by lookups and the victim read
    input logic                     detect_valid_i,
    input logic [set_bits(Cfg)-1:0] detect_set_i,

    // Read of every copy, then the check a cycle later
    output logic                                                         read_o,
    output logic        [set_bits(Cfg)-1:0]                              set_o,
    output logic                                                         check_o,
    input  logic        [       Copies-1:0][Cfg.Ways-1:0][EntryBits-1:0] entry_i,
    input  line_state_t [     Cfg.Ways-1:0]                              state_i,
    input  logic                                                         install_i,

    // Rewrites of failing copies
    output logic [  Copies-1:0]                write_o,
    output logic [  Copies-1:0][ Cfg.Ways-1:0] write_ways_o,
    output logic [Cfg.Ways-1:0][EntryBits-1:0] write_data_o,

    // Line lost in every copy
    output logic                           kill_valid_o,
    output logic       [way_bits(Cfg)-1:0] kill_way_o,
    output line_addr_t                     kill_addr_o,
    output logic                           err_valid_o,
    output err_event_t                     err_o
);

  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned WayBits = way_bits(Cfg);
  localparam int unsigned TagBits = LineAddrBits - SetBits;

  typedef enum logic [1:0] {
    RepairIdle,
    RepairRead,
    RepairCheck
  } repair_state_e;

  repair_state_e               state_q;
  logic          [SetBits-1:0] set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RepairIdle;
      set_q   <= '0;
    end else begin
      unique case (state_q)
        RepairIdle: begin
          if (detect_valid_i) begin
            state_q <= RepairRead;
            set_q   <= detect_set_i;
          end
        end
        RepairRead:  state_q <= RepairCheck;
        RepairCheck: state_q <= RepairIdle;
        default:     state_q <= RepairIdle;
      endcase
    end
  end

  assign read_o  = state_q == RepairRead;
  assign check_o = state_q == RepairCheck;
  assign set_o   = set_q;

  // ===========================================================================
  // Check
  // ===========================================================================

  logic [  Copies-1:0][Cfg.Ways-1:0] good;
  logic [Cfg.Ways-1:0]               any_good;
  logic [Cfg.Ways-1:0]               all_good;
  logic [Cfg.Ways-1:0]               lost;
  logic                              act;
  logic [Cfg.Ways-1:0]               line_valid;

  for (genvar way = 0; way < Cfg.Ways; way++) begin : gen_valid
    assign line_valid[way] = state_i[way].valid;
  end

  always_comb begin
    for (int way = 0; way < Cfg.Ways; way++) begin
      any_good[way] = 1'b0;
      all_good[way] = 1'b1;
      write_data_o[way] = entry_i[0][way];
      for (int copy = Copies - 1; copy >= 0; copy--) begin
        good[copy][way] = !(^entry_i[copy][way][TagBits:0]);
        any_good[way]   = any_good[way] || good[copy][way];
        all_good[way]   = all_good[way] && good[copy][way];
        if (good[copy][way]) begin
          write_data_o[way] = entry_i[copy][way];
        end
      end
      lost[way] = line_valid[way] && !any_good[way];
    end
  end

  // A tag write in the check cycle may have moved the set on, so the repair
  // is dropped and the next lookup that fails starts it again
  assign act = check_o && !install_i;

  always_comb begin
    for (int copy = 0; copy < Copies; copy++) begin
      for (int way = 0; way < Cfg.Ways; way++) begin
        write_ways_o[copy][way] = line_valid[way] && any_good[way] && !good[copy][way];
      end
      write_o[copy] = act && write_ways_o[copy] != '0;
    end
  end

  always_comb begin
    kill_way_o = '0;
    for (int way = Cfg.Ways - 1; way >= 0; way--) begin
      if (lost[way]) begin
        kill_way_o = WayBits'(way);
      end
    end
  end

  assign kill_valid_o = act && lost != '0;

  // ===========================================================================
  // Error event
  // ===========================================================================

  logic [Cfg.Ways-1:0] repaired;
  logic [ WayBits-1:0] event_way;
  logic [ TagBits-1:0] event_tag;

  assign repaired = line_valid & ~all_good & any_good;

  // A line lost in every copy is named by the tag that copy 0 holds. It is
  // exact when the parity bit flipped, and one bit off when a tag bit did.
  assign kill_addr_o = {entry_i[0][kill_way_o][TagBits-1:0], set_q};

  always_comb begin
    event_way = kill_way_o;
    if (!kill_valid_o) begin
      for (int way = Cfg.Ways - 1; way >= 0; way--) begin
        if (repaired[way]) begin
          event_way = WayBits'(way);
        end
      end
    end
    event_tag = kill_valid_o ? kill_addr_o[LineAddrBits-1:SetBits] :
        write_data_o[event_way][TagBits-1:0];
  end

  assign err_valid_o = act && (kill_valid_o || repaired != '0);

  always_comb begin
    err_o            = '0;
    err_o.unit       = UNIT_TAG;
    err_o.cls        = (kill_valid_o && state_i[kill_way_o].dirty) ? ERR_TAG_FATAL : ERR_TAG_PARITY;
    err_o.addr_valid = 1'b1;
    err_o.addr       = {event_tag, set_q, {OffsetBits{1'b0}}};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {RepairIdle, RepairRead, RepairCheck});

  a_read_then_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_o |=> check_o);

  a_write_only_bad_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act |-> (write_ways_o[0] & good[0]) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
