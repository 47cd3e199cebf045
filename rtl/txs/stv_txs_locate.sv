// =============================================================================
// stv_txs_locate.sv : Line address of a state-word parity error
// =============================================================================

module stv_txs_locate
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Words failing parity now, and the event of the previous cycle
    input logic [Cfg.Sets-1:0][Cfg.Ways-1:0] bad_i,
    input logic                              parity_error_i,

    // Tag writes
    input logic install_valid_i,
    input set_t install_set_i,
    input way_t install_way_i,
    input logic kill_valid_i,
    input set_t kill_set_i,
    input way_t kill_way_i,

    // Tag read
    output logic       locate_valid_o,
    output set_t       locate_set_o,
    output way_t       locate_way_o,
    input  logic       locate_ready_i,
    input  logic       locate_rsp_valid_i,
    input  line_addr_t locate_addr_i,
    input  logic       locate_tag_error_i,

    // RAS
    output logic       err_valid_o,
    output err_event_t err_o
);

  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned WayBits = way_bits(Cfg);
  localparam int unsigned SpareBits = 3;

  typedef logic [SetBits-1:0] set_index_t;
  typedef logic [WayBits-1:0] way_index_t;

  // Set and way fields are sized for the largest configuration
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic same_line(logic valid, set_t set, way_t way, set_index_t line_set,
                                     way_index_t line_way);
    return valid && set[SetBits-1:0] == line_set && way[WayBits-1:0] == line_way;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Lowest failing line
  // ===========================================================================

  logic       bad_found;
  set_index_t bad_set;
  way_index_t bad_way;

  stv_txs_first #(
      .Cfg(Cfg)
  ) u_bad_first (
      .marked_i(bad_i),
      .found_o (bad_found),
      .set_o   (bad_set),
      .way_o   (bad_way)
  );

  // ===========================================================================
  // Tag writes before the read
  // ===========================================================================

  logic       install_valid_q;
  set_t       install_set_q;
  way_t       install_way_q;
  logic       kill_valid_q;
  set_t       kill_set_q;
  way_t       kill_way_q;
  set_index_t found_set_q;
  way_index_t found_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_valid_q <= 1'b0;
      kill_valid_q    <= 1'b0;
    end else begin
      install_valid_q <= install_valid_i;
      kill_valid_q    <= kill_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    install_set_q <= install_set_i;
    install_way_q <= install_way_i;
    kill_set_q    <= kill_set_i;
    kill_way_q    <= kill_way_i;
    if (bad_found) begin
      found_set_q <= bad_set;
      found_way_q <= bad_way;
    end
  end

  // ===========================================================================
  // Tag read
  // ===========================================================================

  // One error waits for its tag read at a time. Errors found meanwhile are
  // counted and logged without an address once the event port is free.
  logic                       locate_q;
  logic                       asked_q;
  logic                       stale_q;
  set_index_t                 locate_set_q;
  way_index_t                 locate_way_q;
  logic       [SpareBits-1:0] spare_q;
  set_index_t                 target_set;
  way_index_t                 target_way;
  logic                       found_stale;
  logic                       rewritten;
  logic                       locate_start;
  logic                       spare_add;
  logic                       spare_out;

  assign found_stale = same_line(
      install_valid_q, install_set_q, install_way_q, found_set_q, found_way_q
  ) || same_line(
      kill_valid_q, kill_set_q, kill_way_q, found_set_q, found_way_q
  );

  assign target_set = locate_q ? locate_set_q : found_set_q;
  assign target_way = locate_q ? locate_way_q : found_way_q;
  assign rewritten = same_line(
      install_valid_i, install_set_i, install_way_i, target_set, target_way
  ) || same_line(
      kill_valid_i, kill_set_i, kill_way_i, target_set, target_way
  );

  assign locate_start = parity_error_i && !locate_q;
  assign spare_add = parity_error_i && locate_q;
  assign spare_out = spare_q != '0 && !locate_rsp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locate_q     <= 1'b0;
      asked_q      <= 1'b0;
      stale_q      <= 1'b0;
      locate_set_q <= '0;
      locate_way_q <= '0;
      spare_q      <= '0;
    end else begin
      if (locate_start) begin
        locate_q     <= 1'b1;
        asked_q      <= 1'b0;
        stale_q      <= found_stale || rewritten;
        locate_set_q <= found_set_q;
        locate_way_q <= found_way_q;
      end else if (locate_q) begin
        if (locate_valid_o && locate_ready_i) begin
          asked_q <= 1'b1;
        end
        // stv_tag may hold the read back after taking it, so a rewrite is
        // looked for until the answer
        if (rewritten) begin
          stale_q <= 1'b1;
        end
        if (locate_rsp_valid_i) begin
          locate_q <= 1'b0;
        end
      end
      if (spare_add && !spare_out && spare_q != '1) begin
        spare_q <= spare_q + 1'b1;
      end else if (spare_out && !spare_add) begin
        spare_q <= spare_q - 1'b1;
      end
    end
  end

  assign locate_valid_o = locate_q && !asked_q;
  assign locate_set_o   = set_t'(locate_set_q);
  assign locate_way_o   = way_t'(locate_way_q);

  // ===========================================================================
  // Error event
  // ===========================================================================

  // The event leaves a flop a cycle after the tag answer
  logic       located;
  logic       event_valid;
  err_event_t event_data;
  logic       event_valid_q;
  err_event_t event_q;

  assign located     = !stale_q && !locate_tag_error_i;
  assign event_valid = locate_rsp_valid_i || spare_out;

  always_comb begin
    event_data      = '0;
    event_data.cls  = ERR_STATE_PARITY;
    event_data.unit = UNIT_TXS;
    if (locate_rsp_valid_i) begin
      event_data.set = set_t'(locate_set_q);
      event_data.way = way_t'(locate_way_q);
    end
    if (locate_rsp_valid_i && located) begin
      event_data.addr_valid = 1'b1;
      event_data.addr       = {locate_addr_i, OffsetBits'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_q       <= '0;
    end else begin
      event_valid_q <= event_valid;
      event_q       <= event_data;
    end
  end

  assign err_valid_o = event_valid_q;
  assign err_o       = event_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_answer_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locate_rsp_valid_i |-> locate_q && asked_q);

  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locate_valid_o && !locate_ready_i |=> locate_valid_o && $stable(
      locate_set_o
  ) && $stable(
      locate_way_o
  ));

  a_spare_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_add |-> spare_q != '1);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
