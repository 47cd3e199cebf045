// =============================================================================
// stv_data_sched.sv : Data bank scheduler
// =============================================================================

module stv_data_sched
  import stv_pkg::*;
#(
    parameter stv_cfg_t    Cfg      = StvDefaultCfg,
    parameter int unsigned FixSlots = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Load pipes, first except on banks taken for a starved requester
    input  logic [      1:0]                    ld_valid_i,
    input  logic [      1:0][     BankBits-1:0] ld_bank_i,
    input  logic [      1:0][row_bits(Cfg)-1:0] ld_row_i,
    output logic [Banks-1:0]                    ld_steal_o,

    // Store data buffer
    input  logic                      sdb_rd_valid_i,
    input  logic  [     BankBits-1:0] sdb_rd_bank_i,
    input  logic  [row_bits(Cfg)-1:0] sdb_rd_row_i,
    output logic                      sdb_rd_grant_o,
    input  logic                      sdb_wr_valid_i,
    input  logic  [     BankBits-1:0] sdb_wr_bank_i,
    input  logic  [row_bits(Cfg)-1:0] sdb_wr_row_i,
    input  code_t                     sdb_wr_code_i,
    output logic                      sdb_wr_grant_o,
    output logic                      sdb_read_o,
    output logic  [     BankBits-1:0] sdb_read_bank_o,

    // Whole-line reads, one bank mask per engine
    input  logic [LineReadPorts-1:0][        Banks-1:0] line_rd_banks_i,
    input  logic [LineReadPorts-1:0][row_bits(Cfg)-1:0] line_rd_row_i,
    output logic [LineReadPorts-1:0][        Banks-1:0] line_rd_grant_o,

    // Whole-line write
    input  logic  [        Banks-1:0] line_wr_banks_i,
    input  logic  [row_bits(Cfg)-1:0] line_wr_row_i,
    input  code_t [    LineWords-1:0] line_wr_code_i,
    output logic  [        Banks-1:0] line_wr_grant_o,

    // Correction and poison write-backs
    input  logic  [FixSlots-1:0]                    fix_valid_i,
    input  logic  [FixSlots-1:0][     BankBits-1:0] fix_bank_i,
    input  logic  [FixSlots-1:0][row_bits(Cfg)-1:0] fix_row_i,
    input  code_t [FixSlots-1:0]                    fix_code_i,
    output logic  [FixSlots-1:0]                    fix_grant_o,

    // Scrubber
    input  logic                     scrub_valid_i,
    input  logic [     BankBits-1:0] scrub_bank_i,
    input  logic [row_bits(Cfg)-1:0] scrub_row_i,
    output logic                     scrub_grant_o,

    // Banks
    output logic  [Banks-1:0]                    bank_req_o,
    output logic  [Banks-1:0]                    bank_we_o,
    output logic  [Banks-1:0][row_bits(Cfg)-1:0] bank_row_o,
    output code_t [Banks-1:0]                    bank_wdata_o
);

  localparam int unsigned RowBits = row_bits(Cfg);

  // Requesters after the loads, in their normal order
  localparam int unsigned ReqSdbRd = 0;
  localparam int unsigned ReqSdbWr = 1;
  localparam int unsigned ReqLineRd = 2;
  localparam int unsigned ReqLineWr = ReqLineRd + LineReadPorts;
  localparam int unsigned ReqFix = ReqLineWr + 1;
  localparam int unsigned ReqScrub = ReqFix + FixSlots;
  localparam int unsigned Requesters = ReqScrub + 1;

  // A requester that has waited this long goes ahead of the others
  localparam int unsigned UrgentWait = 8;
  localparam int unsigned WaitBits = 4;

  // A line read still short of words this long after its first request
  // takes their banks from the loads in the next cycle
  localparam int unsigned StealAge = 8;

  // The install, the correction write-backs and the scrub read take their
  // banks the same way, after the buffer posts and the line read steals
  localparam int unsigned InstallAge = 8;
  localparam int unsigned FixAge = 8;
  localparam int unsigned Takers = Requesters - ReqLineWr;

  typedef logic [Banks-1:0] bank_mask_t;
  typedef logic [RowBits-1:0] row_t;

  function automatic bank_mask_t bank_onehot(logic [BankBits-1:0] bank);
    return bank_mask_t'(1) << bank;
  endfunction

  function automatic logic load_holds(logic [1:0] valid, logic [1:0][BankBits-1:0] load_bank,
                                      bank_mask_t stolen_banks, logic [BankBits-1:0] bank);
    return ((valid[0] && load_bank[0] == bank) || (valid[1] && load_bank[1] == bank))
        && !stolen_banks[bank];
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================

  bank_mask_t [Requesters-1:0] request;
  row_t       [Requesters-1:0] request_row;
  logic       [Requesters-1:0] request_write;
  bank_mask_t                  load_busy;
  logic                        post_rd_q;

  always_comb begin
    request = '0;
    request_row = '0;
    request_write = '0;

    request[ReqSdbRd] = sdb_rd_valid_i && !post_rd_q ? bank_onehot(sdb_rd_bank_i) : '0;
    request_row[ReqSdbRd] = sdb_rd_row_i;

    request[ReqSdbWr] = sdb_wr_valid_i ? bank_onehot(sdb_wr_bank_i) : '0;
    request_row[ReqSdbWr] = sdb_wr_row_i;
    request_write[ReqSdbWr] = 1'b1;

    for (int unsigned e = 0; e < LineReadPorts; e++) begin
      request[ReqLineRd+e] = line_rd_banks_i[e];
      request_row[ReqLineRd+e] = line_rd_row_i[e];
    end

    request[ReqLineWr] = line_wr_banks_i;
    request_row[ReqLineWr] = line_wr_row_i;
    request_write[ReqLineWr] = 1'b1;

    for (int unsigned f = 0; f < FixSlots; f++) begin
      request[ReqFix+f] = fix_valid_i[f] ? bank_onehot(fix_bank_i[f]) : '0;
      request_row[ReqFix+f] = fix_row_i[f];
      request_write[ReqFix+f] = 1'b1;
    end

    request[ReqScrub] = scrub_valid_i ? bank_onehot(scrub_bank_i) : '0;
    request_row[ReqScrub] = scrub_row_i;
  end

  always_comb begin
    load_busy = '0;
    for (int unsigned p = 0; p < 2; p++) begin
      if (ld_valid_i[p]) begin
        load_busy = load_busy | bank_onehot(ld_bank_i[p]);
      end
    end
  end

  // ===========================================================================
  // Grants: urgent requesters first, then the rest in order
  // ===========================================================================

  logic       [Requesters-1:0][WaitBits-1:0] wait_q;
  logic       [Requesters-1:0]               urgent;
  bank_mask_t [Requesters-1:0]               grant;

  for (genvar r = 0; r < Requesters; r++) begin : gen_urgent
    assign urgent[r] = wait_q[r] >= WaitBits'(UrgentWait);
  end

  // Line read starvation: the banks a line read still lacks after StealAge
  // cycles are taken from the loads one cycle later, so that the load pipes
  // see a registered mask and replay the loads on them.
  logic       [LineReadPorts-1:0][WaitBits-1:0] line_age_q;
  bank_mask_t [LineReadPorts-1:0]               steal_q;
  bank_mask_t [LineReadPorts-1:0]               steal_d;
  bank_mask_t                                   stolen;

  // Install, correction and scrub starvation, indexed from ReqLineWr
  logic       [     WaitBits-1:0]               install_age_q;
  logic       [       Takers-1:0]               taker_late;
  bank_mask_t [       Takers-1:0]               taker_steal_q;
  bank_mask_t [       Takers-1:0]               taker_steal_d;

  always_comb begin
    taker_late[0] = install_age_q >= WaitBits'(InstallAge - 1);
    for (int unsigned t = 1; t < Takers; t++) begin
      taker_late[t] = wait_q[ReqLineWr+t] >= WaitBits'(FixAge - 1);
    end
  end

  // Store data buffer posts
  //
  // The buffer's grant does not wait for the loads of its cycle. A read or
  // write whose bank a load takes is kept here and done in the next cycle,
  // on its bank taken from the loads. A posted read holds off the next read
  // so that one word comes back per cycle.
  bank_mask_t                post_rd_mask_q;
  bank_mask_t                post_wr_mask_q;
  logic       [BankBits-1:0] post_rd_bank_q;
  row_t                      post_rd_row_q;
  row_t                      post_wr_row_q;
  code_t                     post_wr_code_q;
  bank_mask_t                post_mask;
  logic                      post_rd_d;
  logic                      post_wr_d;

  // The banks of the posts come from their own flops, so that no input of
  // this cycle shares logic with the steal mask sent to the load pipes.
  assign post_mask = post_rd_mask_q | post_wr_mask_q;

  always_comb begin
    stolen = post_mask;
    for (int unsigned e = 0; e < LineReadPorts; e++) begin
      stolen = stolen | steal_q[e];
    end
    for (int unsigned t = 0; t < Takers; t++) begin
      stolen = stolen | taker_steal_q[t];
    end
  end

  // The load pipes get the mask from a flop of its own that drives nothing
  // else, because the port sits far from the grant logic that reads stolen.
  bank_mask_t ld_steal_q;

  assign ld_steal_o = ld_steal_q;

  // The loads own their banks outright, so the arbitration below runs as if
  // they were absent and its grants are masked afterwards. The buffer's
  // grants are not masked, and a load on the bank posts the access. Each grant is
  // also flattened against a precedence matrix built from flops, so no
  // priority chain lies between the request ports and the bank ports.
  bank_mask_t                                  load_owned;
  bank_mask_t [Requesters-1:0]                 steal_mask;
  bank_mask_t [Requesters-1:0]                 steal_grant;
  bank_mask_t                                  steal_taken;
  logic       [Requesters-1:0][Requesters-1:0] precede;
  bank_mask_t [Requesters-1:0]                 grant_free;

  assign load_owned = load_busy & ~stolen;

  always_comb begin
    steal_mask = '0;
    for (int unsigned e = 0; e < LineReadPorts; e++) begin
      steal_mask[ReqLineRd+e] = steal_q[e];
    end
    for (int unsigned t = 0; t < Takers; t++) begin
      steal_mask[ReqLineWr+t] = taker_steal_q[t];
    end
  end

  // Urgent requesters first, then index order
  always_comb begin
    for (int unsigned q = 0; q < Requesters; q++) begin
      for (int unsigned r = 0; r < Requesters; r++) begin
        precede[q][r] = (urgent[q] && !urgent[r]) || (urgent[q] == urgent[r] && q < r);
      end
    end
  end

  // Steals go to the line reads and then the other takers. The
  // masks are disjoint out of reset, but the order keeps one grant per bank
  // in any state.
  function automatic int unsigned steal_rank(int unsigned r);
    if (r >= ReqLineRd && r < ReqLineWr) begin
      return r - ReqLineRd;
    end
    return r < ReqLineRd ? r + LineReadPorts : r;
  endfunction

  always_comb begin
    steal_taken = '0;
    for (int unsigned r = 0; r < Requesters; r++) begin
      bank_mask_t ahead;
      ahead = '0;
      for (int unsigned q = 0; q < Requesters; q++) begin
        if (steal_rank(q) < steal_rank(r)) begin
          ahead = ahead | (request[q] & steal_mask[q]);
        end
      end
      steal_grant[r] = request[r] & steal_mask[r] & ~ahead & ~post_mask;
      steal_taken = steal_taken | (request[r] & steal_mask[r]);
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < Requesters; r++) begin
      bank_mask_t blocked;
      blocked = steal_taken | post_mask;
      for (int unsigned q = 0; q < Requesters; q++) begin
        if (precede[q][r]) begin
          blocked = blocked | request[q];
        end
      end
      grant_free[r] = steal_grant[r] | (request[r] & ~blocked);
    end
  end

  for (genvar r = 0; r < Requesters; r++) begin : gen_grant
    assign grant[r] = grant_free[r] & ~load_owned;
  end

  // A requester of one bank compares it with the loads, which keeps the wide
  // load mask off its grant and off sdb_read_o.
  assign post_rd_d = grant_free[ReqSdbRd] != '0 && load_holds(
      ld_valid_i, ld_bank_i, stolen, sdb_rd_bank_i
  );
  assign post_wr_d = grant_free[ReqSdbWr] != '0 && load_holds(
      ld_valid_i, ld_bank_i, stolen, sdb_wr_bank_i
  );

  bank_mask_t taken;

  always_comb begin
    taken   = (post_rd_d ? request[ReqSdbRd] : '0) | (post_wr_d ? request[ReqSdbWr] : '0);
    steal_d = '0;
    for (int unsigned e = 0; e < LineReadPorts; e++) begin
      if (line_age_q[e] >= WaitBits'(StealAge - 1)) begin
        steal_d[e] = request[ReqLineRd+e] & ~grant[ReqLineRd+e] & ~taken;
        taken = taken | steal_d[e];
      end
    end
    for (int unsigned t = 0; t < Takers; t++) begin
      taker_steal_d[t] = '0;
      if (taker_late[t]) begin
        taker_steal_d[t] = request[ReqLineWr+t] & ~grant[ReqLineWr+t] & ~taken;
        taken = taken | taker_steal_d[t];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      line_age_q <= '0;
      steal_q <= '0;
      post_rd_q <= 1'b0;
      post_rd_mask_q <= '0;
      post_wr_mask_q <= '0;
      install_age_q <= '0;
      taker_steal_q <= '0;
      ld_steal_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Requesters; r++) begin
        if (request[r] == '0 || (r <= ReqSdbWr && grant_free[r] != '0) || grant[r] != '0) begin
          wait_q[r] <= '0;
        end else if (!(&wait_q[r])) begin
          wait_q[r] <= wait_q[r] + 1'b1;
        end
      end
      for (int unsigned e = 0; e < LineReadPorts; e++) begin
        if ((request[ReqLineRd+e] & ~grant[ReqLineRd+e]) == '0) begin
          line_age_q[e] <= '0;
        end else if (!(&line_age_q[e])) begin
          line_age_q[e] <= line_age_q[e] + 1'b1;
        end
      end
      steal_q <= steal_d;
      post_rd_q <= post_rd_d;
      post_rd_mask_q <= post_rd_d ? request[ReqSdbRd] : '0;
      post_wr_mask_q <= post_wr_d ? request[ReqSdbWr] : '0;
      if ((request[ReqLineWr] & ~grant[ReqLineWr]) == '0) begin
        install_age_q <= '0;
      end else if (!(&install_age_q)) begin
        install_age_q <= install_age_q + 1'b1;
      end
      taker_steal_q <= taker_steal_d;
      ld_steal_q <= taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_rd_d) begin
      post_rd_bank_q <= sdb_rd_bank_i;
      post_rd_row_q  <= sdb_rd_row_i;
    end
    if (post_wr_d) begin
      post_wr_row_q  <= sdb_wr_row_i;
      post_wr_code_q <= sdb_wr_code_i;
    end
  end

  assign sdb_rd_grant_o = grant_free[ReqSdbRd] != '0;
  assign sdb_wr_grant_o = grant_free[ReqSdbWr] != '0;
  assign sdb_read_o = (sdb_rd_grant_o && !post_rd_d) || post_rd_q;
  assign sdb_read_bank_o = post_rd_q ? post_rd_bank_q : sdb_rd_bank_i;
  for (genvar e = 0; e < LineReadPorts; e++) begin : gen_line_rd_grant
    assign line_rd_grant_o[e] = grant[ReqLineRd+e];
  end
  assign line_wr_grant_o = grant[ReqLineWr];
  for (genvar f = 0; f < FixSlots; f++) begin : gen_fix_grant
    assign fix_grant_o[f] = grant_free[ReqFix+f] != '0 && !load_holds(
        ld_valid_i, ld_bank_i, stolen, fix_bank_i[f]
    );
  end
  assign scrub_grant_o = grant_free[ReqScrub] != '0 && !load_holds(
      ld_valid_i, ld_bank_i, stolen, scrub_bank_i
  );

  // ===========================================================================
  // Bank ports
  // ===========================================================================

  // Rows and write data of the other requesters are selected without the
  // loads. A bank a load owns never writes, so its write data is left as is.
  bank_mask_t             free_req;
  bank_mask_t             free_we;
  row_t       [Banks-1:0] free_row;

  always_comb begin
    free_req = '0;
    free_we = '0;
    free_row = '0;
    bank_wdata_o = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned r = 0; r < Requesters; r++) begin
        free_req[b] = free_req[b] | grant_free[r][b];
        free_we[b]  = free_we[b] | (grant_free[r][b] & request_write[r]);
        free_row[b] = free_row[b] | (grant_free[r][b] ? request_row[r] : '0);
      end
      if (post_mask[b]) begin
        free_req[b] = 1'b1;
        free_we[b]  = post_wr_mask_q[b];
        free_row[b] = post_wr_mask_q[b] ? post_wr_row_q : post_rd_row_q;
      end
      bank_wdata_o[b] = (grant_free[ReqSdbWr][b] ? sdb_wr_code_i : '0) |
          (post_wr_mask_q[b] ? post_wr_code_q : '0) |
          (grant_free[ReqLineWr][b] ? line_wr_code_i[b%LineWords] : '0);
      for (int unsigned f = 0; f < FixSlots; f++) begin
        bank_wdata_o[b] = bank_wdata_o[b] | (grant_free[ReqFix+f][b] ? fix_code_i[f] : '0);
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      if (ld_valid_i[0] && ld_bank_i[0] == BankBits'(b)) begin
        bank_req_o[b] = 1'b1;
        bank_we_o[b]  = 1'b0;
        bank_row_o[b] = ld_row_i[0];
      end else if (ld_valid_i[1] && ld_bank_i[1] == BankBits'(b)) begin
        bank_req_o[b] = 1'b1;
        bank_we_o[b]  = 1'b0;
        bank_row_o[b] = ld_row_i[1];
      end else begin
        bank_req_o[b] = free_req[b];
        bank_we_o[b]  = free_we[b];
        bank_row_o[b] = free_row[b];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  always_comb begin
    bank_mask_t seen;
    seen = load_busy;
    for (int unsigned r = 0; r < Requesters; r++) begin
      assert final ((grant[r] & seen) == '0);
      assert final ((grant[r] & ~request[r]) == '0);
      seen = seen | grant[r];
    end
  end

  for (genvar f = 0; f < FixSlots; f++) begin : gen_assert_fix_grant
    a_fix_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fix_grant_o[f] == (grant[ReqFix+f] != '0));
  end

  a_scrub_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_grant_o == (grant[ReqScrub] != '0));

  a_post_read_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_rd_d == ((grant_free[ReqSdbRd] & load_owned) != '0));

  a_post_write_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_wr_d == ((grant_free[ReqSdbWr] & load_owned) != '0));

  // A posted access always gets its bank
  a_post_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (post_rd_mask_q & post_wr_mask_q) == '0);

  a_post_read_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_rd_q |-> post_rd_mask_q == bank_onehot(
      post_rd_bank_q
  ));

  a_post_no_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (post_mask & load_busy) == '0);

  a_post_read_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) post_rd_q |-> request[ReqSdbRd] == '0);

  // The port flop holds exactly the posted and stolen banks
  a_steal_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_steal_o == stolen);

  // The load pipes keep off the banks taken for a line read
  a_steal_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (load_busy & stolen) == '0);

  // Two loads share a bank only for one word
  a_load_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ld_valid_i[0] && ld_valid_i[1] && ld_bank_i[0] == ld_bank_i[1] |-> ld_row_i[0] == ld_row_i[1]);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
