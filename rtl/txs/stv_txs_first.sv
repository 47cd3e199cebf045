// =============================================================================
// stv_txs_first.sv : Lowest marked line of a state plane
// =============================================================================

module stv_txs_first
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg
) (
    input  logic [     Cfg.Sets-1:0][Cfg.Ways-1:0] marked_i,
    output logic [set_bits(Cfg)-1:0]               set_o,
    output logic [way_bits(Cfg)-1:0]               way_o
);

  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned WayBits = way_bits(Cfg);

  // Lowest set first, then the lowest way in it
  logic [Cfg.Sets-1:0] set_marked;

  always_comb begin
    for (int set = 0; set < Cfg.Sets; set++) begin
      set_marked[set] = |marked_i[set];
    end

    set_o = '0;
    for (int set = Cfg.Sets - 1; set >= 0; set--) begin
      if (set_marked[set]) begin
        set_o = SetBits'(set);
      end
    end

    way_o = '0;
    for (int way = Cfg.Ways - 1; way >= 0; way--) begin
      if (marked_i[set_o][way]) begin
        way_o = WayBits'(way);
      end
    end
  end

endmodule
