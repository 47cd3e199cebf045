// =============================================================================
// stv_tag_plru.sv : Tree pseudo-LRU bits per set
// =============================================================================

module stv_tag_plru #(
    parameter int unsigned Sets    = 128,
    parameter int unsigned Ways    = 8,
    parameter int unsigned Touches = 4
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic [     Touches-1:0]                   touch_valid_i,
    input  logic [     Touches-1:0][$clog2(Sets)-1:0] touch_set_i,
    input  logic [     Touches-1:0][$clog2(Ways)-1:0] touch_way_i,
    input  logic [$clog2(Sets)-1:0]                   read_set_i,
    output logic [        Ways-2:0]                   read_bits_o
);

  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned Nodes = Ways - 1;

  typedef logic [Nodes-1:0] tree_t;

  // Node n has children 2n+1 (lower ways) and 2n+2 (upper ways). A node bit
  // of 1 points the next victim at the upper half.
  function automatic tree_t touch(tree_t bits, logic [WayBits-1:0] way);
    tree_t next;
    int unsigned node;
    next = bits;
    node = 0;
    for (int level = 0; level < WayBits; level++) begin
      next[node] = !way[WayBits-1-level];
      node = 2 * node + 1 + int'(way[WayBits-1-level]);
    end
    return next;
  endfunction

  tree_t tree_q[Sets];
  tree_t tree_d[Sets];

  // Touches of one set in one cycle apply in port order
  always_comb begin
    tree_d = tree_q;
    for (int source = 0; source < Touches; source++) begin
      if (touch_valid_i[source]) begin
        tree_d[touch_set_i[source]] = touch(tree_d[touch_set_i[source]], touch_way_i[source]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < Sets; set++) begin
        tree_q[set] <= '0;
      end
    end else begin
      tree_q <= tree_d;
    end
  end

  assign read_bits_o = tree_q[read_set_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  for (genvar source = 0; source < Touches; source++) begin : gen_check
    a_touch_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        touch_valid_i[source] |-> int'(touch_set_i[source]) < Sets);
  end
  // verilator lint_on SYNCASYNCNET
`endif

  if (Ways < 2 || (1 << WayBits) != Ways) begin : gen_ways_error
    $error("stv_tag_plru: Ways must be a power of two of at least 2");
  end

endmodule
