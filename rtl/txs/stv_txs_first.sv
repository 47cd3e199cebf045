// =============================================================================
// stv_txs_first.sv : Lowest marked line of a state plane
// =============================================================================

module stv_txs_first
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg
) (
    input  logic [     Cfg.Sets-1:0][Cfg.Ways-1:0] marked_i,
    output logic                                   found_o,
    output logic [set_bits(Cfg)-1:0]               set_o,
    output logic [way_bits(Cfg)-1:0]               way_o
);

  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned WayBits = way_bits(Cfg);
  localparam int unsigned IndexBits = SetBits + WayBits;
  localparam int unsigned Lines = Cfg.Sets * Cfg.Ways;

  typedef logic [IndexBits-1:0] index_t;

  // Lines are numbered set first, so the lowest line number is the lowest
  // set and then the lowest way in it. A tree of pairs keeps the depth at
  // one select per index bit.
  for (genvar level = 0; level <= IndexBits; level++) begin : gen_level
    localparam int unsigned Nodes = Lines >> level;

    logic [Nodes-1:0] any;

    if (level == 0) begin : gen_leaf
      assign any = marked_i;
    end else begin : gen_pair
      index_t [Nodes-1:0] index;

      for (genvar node = 0; node < Nodes; node++) begin : gen_node
        logic   low_any;
        logic   high_any;
        index_t low_index;
        index_t high_index;

        assign low_any  = gen_level[level-1].any[2*node];
        assign high_any = gen_level[level-1].any[2*node+1];
        if (level == 1) begin : gen_first
          assign low_index  = '0;
          assign high_index = '0;
        end else begin : gen_next
          assign low_index  = gen_level[level-1].gen_pair.index[2*node];
          assign high_index = gen_level[level-1].gen_pair.index[2*node+1];
        end
        assign any[node]   = low_any || high_any;
        assign index[node] = low_any ? low_index : high_index | index_t'(1 << (level - 1));
      end
    end
  end

  assign found_o = gen_level[IndexBits].any[0];
  assign set_o   = gen_level[IndexBits].gen_pair.index[0][IndexBits-1:WayBits];
  assign way_o   = gen_level[IndexBits].gen_pair.index[0][WayBits-1:0];

endmodule
