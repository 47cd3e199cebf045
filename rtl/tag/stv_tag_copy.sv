// =============================================================================
// stv_tag_copy.sv : One tag array copy with write bypass
// =============================================================================

module stv_tag_copy #(
    parameter int unsigned Sets      = 128,
    parameter int unsigned Ways      = 8,
    parameter int unsigned EntryBits = 33
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   rd_en_i,
    input  logic [$clog2(Sets)-1:0]                rd_set_i,
    output logic [        Ways-1:0][EntryBits-1:0] rd_data_o,
    input  logic                                   wr_en_i,
    input  logic [$clog2(Sets)-1:0]                wr_set_i,
    input  logic [        Ways-1:0][EntryBits-1:0] wr_data_i,
    input  logic [        Ways-1:0]                wr_ways_i
);

  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned Width = Ways * EntryBits;

  logic [Width-1:0] ram_rd_data;
  logic [Width-1:0] ram_wr_mask;

  for (genvar way = 0; way < Ways; way++) begin : gen_mask
    assign ram_wr_mask[way*EntryBits+:EntryBits] = {EntryBits{wr_ways_i[way]}};
  end

  stv_ram_1r1w #(
      .Depth(Sets),
      .Width(Width)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_set_i),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_set_i),
      .wr_data_i(wr_data_i),
      .wr_mask_i(ram_wr_mask)
  );

  // The RAM returns the old word when one set is read and written in a cycle,
  // but a lookup must see a write made in its own cycle, so the written ways
  // are forwarded over the RAM output.
  logic [Ways-1:0]                bypass_ways_q;
  logic [Ways-1:0][EntryBits-1:0] bypass_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_ways_q <= '0;
    end else if (rd_en_i) begin
      bypass_ways_q <= (wr_en_i && wr_set_i == rd_set_i) ? wr_ways_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i && wr_en_i) begin
      bypass_data_q <= wr_data_i;
    end
  end

  for (genvar way = 0; way < Ways; way++) begin : gen_way
    assign rd_data_o[way] = bypass_ways_q[way] ? bypass_data_q[way] :
        ram_rd_data[way*EntryBits+:EntryBits];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_rd_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> int'(rd_set_i) < Sets);

  a_wr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> int'(wr_set_i) < Sets);

  a_wr_has_ways :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> wr_ways_i != '0);
  // verilator lint_on SYNCASYNCNET
`endif

  if (SetBits == 0) begin : gen_sets_error
    $error("stv_tag_copy: Sets must be at least 2");
  end

endmodule
