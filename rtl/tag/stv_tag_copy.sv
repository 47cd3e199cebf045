// =============================================================================
// stv_tag_copy.sv : One tag array copy with write bypass and compare
// =============================================================================

module stv_tag_copy #(
    parameter int unsigned Sets      = 128,
    parameter int unsigned Ways      = 8,
    parameter int unsigned TagBits   = 31,
    parameter int unsigned EntryBits = TagBits + 2
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   rd_en_i,
    input  logic [$clog2(Sets)-1:0]                rd_set_i,
    output logic [        Ways-1:0][EntryBits-1:0] rd_data_o,
    input  logic                                   wr_en_i,
    input  logic [$clog2(Sets)-1:0]                wr_set_i,
    input  logic [        Ways-1:0][EntryBits-1:0] wr_data_i,
    input  logic [        Ways-1:0]                wr_ways_i,

    // Lookup tag taken with the read, compared with the entries a cycle later
    input  logic               cmp_load_i,
    input  logic [TagBits-1:0] cmp_tag_i,
    output logic [   Ways-1:0] cmp_match_o,
    output logic [   Ways-1:0] cmp_bad_o,

    // Parity split by source: the macro word, and a held or forwarded word
    output logic [Ways-1:0] cmp_raw_o,
    output logic [Ways-1:0] cmp_raw_match_o,
    output logic [Ways-1:0] cmp_raw_bad_o,
    output logic [Ways-1:0] cmp_kept_match_o,
    output logic [Ways-1:0] cmp_kept_bad_o
);

  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned Width = Ways * EntryBits;

  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [TagBits-1:0] tag_t;

  // The spare bit above the parity bit is never checked
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic entry_bad(entry_t entry);
    return ^entry[TagBits:0];
  endfunction

  // An entry whose tag equals the lookup tag passes parity exactly when its
  // parity bit equals the parity of the lookup tag
  function automatic logic entry_match(entry_t entry, tag_t tag, logic tag_parity);
    return entry[TagBits-1:0] == tag && entry[TagBits] == tag_parity;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Array
  // ===========================================================================

  logic [Width-1:0] ram_rd_data;
  logic [Width-1:0] ram_wr_mask;

  for (genvar way = 0; way < Ways; way++) begin : gen_mask
    assign ram_wr_mask[way*EntryBits+:EntryBits] = {EntryBits{wr_ways_i[way]}};
  end

  // The macro word reaches the compare without the hold multiplexer, which
  // is kept here behind it
  stv_ram_1r1w #(
      .Depth   (Sets),
      .Width   (Width),
      .HoldRead(1'b0)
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

  // ===========================================================================
  // Read hold and write bypass
  // ===========================================================================

  // The macro output is undefined after an idle read cycle, so the last word
  // read is kept. The copy has no reset because it is undefined before the
  // first read.
  logic                           read_q;
  logic [Ways-1:0][EntryBits-1:0] raw_data;
  logic [Ways-1:0][EntryBits-1:0] hold_data_q;
  logic [Ways-1:0][EntryBits-1:0] read_data;

  assign raw_data = ram_rd_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      hold_data_q <= raw_data;
    end
  end

  assign read_data = read_q ? raw_data : hold_data_q;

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
    assign rd_data_o[way] = bypass_ways_q[way] ? bypass_data_q[way] : read_data[way];
  end

  // ===========================================================================
  // Lookup compare
  // ===========================================================================

  // The compare and the parity check run on the macro word, and the hold and
  // the bypass only select finished per-way results. The results of a held
  // word and of a forwarded write are formed a cycle ahead and registered
  // with them. The lookup tag changes only with a read, so a held result
  // still answers for the current tag.
  tag_t            cmp_tag_q;
  tag_t            cmp_tag_d;
  logic            cmp_parity_q;
  logic [Ways-1:0] raw_match;
  logic [Ways-1:0] raw_bad;
  logic [Ways-1:0] read_match;
  logic [Ways-1:0] read_bad;
  logic [Ways-1:0] hold_match_q;
  logic [Ways-1:0] hold_bad_q;
  logic [Ways-1:0] bypass_match_q;
  logic [Ways-1:0] bypass_bad_q;

  assign cmp_tag_d = cmp_load_i ? cmp_tag_i : cmp_tag_q;

  always_ff @(posedge clk_i) begin
    if (cmp_load_i) begin
      cmp_tag_q    <= cmp_tag_i;
      cmp_parity_q <= ^cmp_tag_i;
    end
  end

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      raw_match[way] = entry_match(raw_data[way], cmp_tag_q, cmp_parity_q);
      raw_bad[way]   = entry_bad(raw_data[way]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      hold_match_q <= raw_match;
      hold_bad_q   <= raw_bad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i && wr_en_i) begin
      for (int way = 0; way < Ways; way++) begin
        bypass_match_q[way] <= entry_match(wr_data_i[way], cmp_tag_d, ^cmp_tag_d);
        bypass_bad_q[way]   <= entry_bad(wr_data_i[way]);
      end
    end
  end

  assign read_match = read_q ? raw_match : hold_match_q;
  assign read_bad   = read_q ? raw_bad : hold_bad_q;

  for (genvar way = 0; way < Ways; way++) begin : gen_result
    assign cmp_match_o[way] = bypass_ways_q[way] ? bypass_match_q[way] : read_match[way];
    assign cmp_bad_o[way]   = bypass_ways_q[way] ? bypass_bad_q[way] : read_bad[way];
  end

  // The answer gates the late macro results with flop terms only
  assign cmp_raw_o        = read_q ? ~bypass_ways_q : '0;
  assign cmp_raw_match_o  = raw_match;
  assign cmp_raw_bad_o    = raw_bad;
  assign cmp_kept_match_o = (bypass_ways_q & bypass_match_q) | (~bypass_ways_q & hold_match_q);
  assign cmp_kept_bad_o   = (bypass_ways_q & bypass_bad_q) | (~bypass_ways_q & hold_bad_q);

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

  a_cmp_with_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_load_i |-> rd_en_i);

  // The selected results are those of the word on the read port
  logic [Ways-1:0] word_match;
  logic [Ways-1:0] word_bad;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      word_match[way] = rd_data_o[way][TagBits-1:0] == cmp_tag_q && !entry_bad(rd_data_o[way]);
      word_bad[way]   = entry_bad(rd_data_o[way]);
    end
  end

  a_cmp_match_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q |-> cmp_match_o == word_match);

  a_cmp_bad_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q |-> cmp_bad_o == word_bad);

  a_cmp_bad_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_bad_o == ((cmp_raw_o & cmp_raw_bad_o) | (~cmp_raw_o & cmp_kept_bad_o)));

  a_cmp_match_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_match_o == ((cmp_raw_o & cmp_raw_match_o) | (~cmp_raw_o & cmp_kept_match_o)));

  // Without a read the word, the tag and the results all stay as they were
  a_cmp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_q |-> $stable(
      rd_data_o
  ) && $stable(
      cmp_tag_q
  ) && $stable(
      cmp_match_o
  ) && $stable(
      cmp_bad_o
  ));
  // verilator lint_on SYNCASYNCNET
`endif

  if (SetBits == 0) begin : gen_sets_error
    $error("stv_tag_copy: Sets must be at least 2");
  end

  if (EntryBits < TagBits + 1) begin : gen_entry_error
    $error("stv_tag_copy: an entry must hold the tag and its parity bit");
  end

endmodule
