// =============================================================================
// stv_wb.sv : Writeback buffer
// =============================================================================

module stv_wb
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg        = StvDefaultCfg,
    parameter type      wb_alloc_t = stv_pkg::wb_alloc_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation (0: MSHR evictions and copies, 1: victim-buffer drain)
    input  logic      [1:0] alloc_valid_i,
    input  wb_alloc_t [1:0] alloc_i,
    output logic      [1:0] alloc_ready_o,

    // Thread whose stores wait for the clean copy under way
    input logic [Threads-1:0] copy_owner_i,

    // Miss searches, answered one cycle later
    input  line_addr_t [SearchPorts-1:0] search_addr_i,
    output logic       [SearchPorts-1:0] search_hit_o,

    // Snoop lookup (answered one cycle later) and data read
    input  logic           snp_lookup_valid_i,
    input  line_addr_t     snp_lookup_addr_i,
    output logic           snp_lookup_hit_o,
    output logic           snp_lookup_busy_o,
    input  logic           snp_read_valid_i,
    input  line_addr_t     snp_read_addr_i,
    output logic           snp_read_rsp_valid_o,
    output wb_search_rsp_t snp_read_rsp_o,

    // Fabric
    output logic      fab_req_valid_o,
    output fab_req_t  fab_req_o,
    input  logic      fab_req_ready_i,
    output logic      fab_wdat_valid_o,
    output fab_wdat_t fab_wdat_o,
    input  logic      fab_wdat_ready_i,
    input  logic      fab_comp_valid_i,
    input  fab_id_t   fab_comp_id_i,
    input  logic      fab_fatal_valid_i,
    input  fab_id_t   fab_fatal_id_i,

    // Line updates and flashes, for entries that a later store supersedes
    input logic         [UpdatePorts-1:0] update_all_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input line_update_t [UpdatePorts-1:0] update_all_i,
    // verilator lint_on UNUSEDSIGNAL
    input flash_t                         flash_i,

    // RAS
    output logic       err_valid_o,
    output err_event_t err_o
);

  localparam int unsigned Entries = Cfg.WbEntries;
  localparam int unsigned IndexBits = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned StoredBits = LineWords * CodeBits;
  localparam int unsigned HalfWords = LineWords / 2;

  typedef logic [IndexBits-1:0] index_t;

  typedef enum logic [2:0] {
    ENTRY_FREE = 3'd0,
    ENTRY_REQ  = 3'd1,
    ENTRY_DATA = 3'd2,
    ENTRY_SEND = 3'd3,
    ENTRY_COMP = 3'd4
  } entry_state_e;

  // ===========================================================================
  // Entries
  // ===========================================================================

  entry_state_e [Entries-1:0]              state_q;
  wb_kind_e     [Entries-1:0]              kind_q;
  line_addr_t   [Entries-1:0]              addr_q;
  logic         [Entries-1:0]              comp_q;
  logic         [Entries-1:0]              superseded_q;
  logic         [Entries-1:0]              marked_q;
  logic         [Entries-1:0]              again_q;
  logic         [Entries-1:0][Threads-1:0] spec_writer_q;
  logic         [Entries-1:0]              snoopable;
  logic         [Entries-1:0]              valid;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      valid[e] = state_q[e] != ENTRY_FREE;
    end
  end

  function automatic logic [Entries-1:0] match(line_addr_t addr, logic [Entries-1:0] live,
                                               line_addr_t [Entries-1:0] entry_addr);
    logic [Entries-1:0] hit;
    for (int unsigned e = 0; e < Entries; e++) begin
      hit[e] = live[e] && entry_addr[e] == addr;
    end
    return hit;
  endfunction

  // ===========================================================================
  // Allocation
  // ===========================================================================

  // A request is judged in the cycle it is offered and taken in the next one
  // from the ready flops, so each port takes at most one line every two
  // cycles. The free entry and the absorbing entry are chosen in the judging
  // cycle, and the entries that this cycle's allocation and completions change
  // are counted as they will be.
  logic      [        1:0] alloc_line_busy;
  logic      [        1:0] alloc_candidate;
  logic      [        1:0] alloc_taken;
  logic                    alloc_port;
  logic                    alloc_turn_q;
  logic                    alloc;
  logic                    absorb;
  index_t                  write_index;
  logic      [Entries-1:0] alloc_onehot;
  logic      [Entries-1:0] leaving;
  logic      [Entries-1:0] free_next;
  logic                    free_next_any;
  index_t                  free_next_index;
  logic                    absorb_next;
  index_t                  absorb_next_index;
  logic                    next_port;
  wb_alloc_t               alloc_sel;

  logic      [        1:0] ready_q;
  logic                    absorb_q;
  index_t                  absorb_index_q;
  index_t                  free_index_q;

  assign alloc_ready_o = ready_q;
  assign alloc_taken   = alloc_valid_i & ready_q;
  assign absorb        = alloc_taken[0] && absorb_q;
  assign alloc         = |alloc_taken && !absorb;
  assign alloc_port    = alloc_taken[1];
  assign write_index   = absorb ? absorb_index_q : free_index_q;
  assign alloc_sel     = alloc_i[alloc_port];

  always_comb begin
    alloc_onehot = '0;
    if (alloc) begin
      alloc_onehot[free_index_q] = 1'b1;
    end
  end

  always_comb begin
    free_next_any   = 1'b0;
    free_next_index = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      free_next[e] = !valid[e] && !alloc_onehot[e];
      if (free_next[e]) begin
        free_next_any   = 1'b1;
        free_next_index = index_t'(e);
      end
    end
  end

  // A line allocated in this cycle is busy for the next judgement
  always_comb begin
    for (int unsigned port = 0; port < 2; port++) begin
      alloc_line_busy[port] = |match(alloc_i[port].addr, valid, addr_q) ||
          (alloc && alloc_sel.addr == alloc_i[port].addr);
      alloc_candidate[port] = alloc_valid_i[port] && !alloc_taken[port] && !alloc_line_busy[port];
    end
  end

  // Ports take turns when both can go
  always_comb begin
    next_port = (alloc_candidate == 2'b11) ? alloc_turn_q : alloc_candidate[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q        <= '0;
      absorb_q       <= 1'b0;
      absorb_index_q <= '0;
      free_index_q   <= '0;
    end else begin
      ready_q        <= '0;
      absorb_q       <= absorb_next;
      absorb_index_q <= absorb_next_index;
      free_index_q   <= free_next_index;
      if (absorb_next) begin
        ready_q[0] <= 1'b1;
      end else if (|alloc_candidate && free_next_any) begin
        ready_q[next_port] <= 1'b1;
      end
    end
  end

  // The requester passed over at a meeting goes first at the next one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_turn_q <= 1'b0;
    end else if (|alloc_taken && alloc_valid_i[!alloc_port]) begin
      alloc_turn_q <= !alloc_port;
    end
  end

  // ===========================================================================
  // Data storage
  // ===========================================================================

  logic   [StoredBits-1:0] ram_wdata;
  logic                    ram_rd;
  index_t                  ram_rd_index;
  logic   [StoredBits-1:0] ram_rdata;


  for (genvar word = 0; word < LineWords; word++) begin : gen_encode
    stv_secded_enc u_enc (
        .data_i  (alloc_sel.data[word*WordBits+:WordBits]),
        .poison_i(alloc_sel.poison[word]),
        .code_o  (ram_wdata[word*CodeBits+:CodeBits])
    );
  end

  stv_ram_1r1w #(
      .Depth(Entries),
      .Width(StoredBits)
  ) u_data (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (ram_rd),
      .rd_addr_i(ram_rd_index),
      .rd_data_o(ram_rdata),
      .wr_en_i  (alloc || absorb),
      .wr_addr_i(write_index),
      .wr_data_i(ram_wdata),
      .wr_mask_i('1)
  );

  line_data_t read_data;
  line_mask_t read_poison;
  line_mask_t read_uncorrectable;
  line_mask_t read_corrected;

  for (genvar word = 0; word < LineWords; word++) begin : gen_decode
    // The error classes below carry all the decoder says
    // verilator lint_off UNUSEDSIGNAL
    logic unused_nonzero;
    // verilator lint_on UNUSEDSIGNAL
    logic poison;

    stv_secded_dec u_dec (
        .code_i            (ram_rdata[word*CodeBits+:CodeBits]),
        .data_o            (read_data[word*WordBits+:WordBits]),
        .syndrome_nonzero_o(unused_nonzero),
        .corrected_o       (read_corrected[word]),
        .uncorrectable_o   (read_uncorrectable[word]),
        .poison_o          (poison)
    );

    assign read_poison[word] = poison || read_uncorrectable[word];
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  // A rollback checks the state word of every line it clears, and an upset
  // written in its cycle is found one cycle later. A clean copy's REQ waits
  // until the flush of such a mark has reached the copy engine, so that a
  // copy of a marked line can still be turned into its poisoned WB_FULL. A
  // copy's REQ offered and not yet taken is withdrawn for that time. The
  // withdrawal in the rollback cycle itself masks the valid flop, which is
  // the one path from an input to the REQ.
  localparam int unsigned MarkWait = 3;

  logic [1:0] rollback_wait_q;
  logic       mark_wait;

  assign mark_wait = |flash_i.rollback || rollback_wait_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollback_wait_q <= '0;
    end else if (|flash_i.rollback) begin
      rollback_wait_q <= 2'(MarkWait);
    end else if (rollback_wait_q != '0) begin
      rollback_wait_q <= rollback_wait_q - 1'b1;
    end
  end

  function automatic fab_req_op_e kind_op(wb_kind_e kind);
    unique case (kind)
      WB_KIND_KEEP_EXCL:   return REQ_WB_KEEP_EXCL;
      WB_KIND_KEEP_SHARED: return REQ_WB_KEEP_SHARED;
      default:             return REQ_WB_FULL;
    endcase
  endfunction

  // The REQ leaves a flop and is held until stv_fab takes it. The next one is
  // chosen while the current one is taken or withdrawn, and a line allocated
  // in that cycle can be chosen straight from its request.
  logic                   mark_offer;
  logic     [Entries-1:0] mark_hit;
  logic     [Entries-1:0] req_blocked;
  logic                   req_valid_q;
  index_t                 req_index_q;
  fab_req_t               req_q;
  logic                   req_taken;
  logic                   req_withdraw;
  logic                   req_load;
  logic                   req_pick;
  index_t                 req_pick_index;
  fab_req_t               req_pick_req;

  assign mark_offer = alloc_valid_i[0] && alloc_i[0].kind == WB_KIND_FULL && &alloc_i[0].poison;
  assign mark_hit = match(alloc_i[0].addr, valid, addr_q);

  assign req_taken = fab_req_valid_o && fab_req_ready_i;
  assign req_withdraw = req_valid_q && !req_taken && req_q.op == REQ_WB_KEEP_EXCL && mark_wait;
  assign req_load = !req_valid_q || req_taken || req_withdraw;

  // A copy that a mark offer may take over is not chosen
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      req_blocked[e] = kind_q[e] == WB_KIND_KEEP_EXCL && (mark_wait || (mark_offer && mark_hit[e]));
    end
  end

  always_comb begin
    req_pick       = 1'b0;
    req_pick_index = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (state_q[e] == ENTRY_REQ && !req_blocked[e] &&
          !(req_valid_q && req_index_q == index_t'(e))) begin
        req_pick       = 1'b1;
        req_pick_index = index_t'(e);
      end
    end
    req_pick_req      = '0;
    req_pick_req.op   = kind_op(kind_q[req_pick_index]);
    req_pick_req.id   = fab_id_t'(FabIdWbBase + int'(req_pick_index));
    req_pick_req.addr = addr_q[req_pick_index];
    if (!req_pick && alloc && !(alloc_sel.kind == WB_KIND_KEEP_EXCL && mark_wait)) begin
      req_pick          = 1'b1;
      req_pick_index    = free_index_q;
      req_pick_req.op   = kind_op(alloc_sel.kind);
      req_pick_req.id   = fab_id_t'(FabIdWbBase + int'(free_index_q));
      req_pick_req.addr = alloc_sel.addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_index_q <= '0;
      req_q       <= '0;
    end else if (req_load) begin
      req_valid_q <= req_pick;
      req_index_q <= req_pick_index;
      req_q       <= req_pick_req;
    end
  end

  assign fab_req_valid_o = req_valid_q && !(req_q.op == REQ_WB_KEEP_EXCL && |flash_i.rollback);
  assign fab_req_o       = req_q;

  // ===========================================================================
  // Marked lines
  // ===========================================================================

  // The poisoned WB_FULL of a marked line takes over the line's live clean
  // copy. A copy whose REQ has not been offered becomes that WB_FULL. One
  // whose REQ has been offered has its beats still to come poisoned and is
  // sent again as the WB_FULL after its RSP_COMP, so only one writeback of
  // the line is ever in flight. The entry is chosen in the judging cycle and
  // must not free at its end.
  logic [Entries-1:0] absorbable;

  always_comb begin
    absorb_next_index = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      absorbable[e] = mark_hit[e] && !leaving[e] &&
          (marked_q[e] || (kind_q[e] == WB_KIND_KEEP_EXCL &&
                           !(req_valid_q && !req_taken && req_index_q == index_t'(e))));
      if (absorbable[e]) begin
        absorb_next_index = index_t'(e);
      end
    end
  end

  assign absorb_next = mark_offer && !alloc_taken[0] && |absorbable;

  // ===========================================================================
  // Data reads: snoop reads first, then outgoing lines
  // ===========================================================================

  logic       [Entries-1:0] snoop_read_hit;
  logic                     snoop_read_any;
  index_t                   snoop_read_index;
  logic                     send_any;
  index_t                   send_index;
  logic                     send_read;
  logic                     buffer_free_next;

  logic                     snoop_pending_q;
  logic                     snoop_hit_q;
  logic                     send_pending_q;
  index_t                   send_pending_index_q;

  logic                     buffer_valid_q;
  index_t                   buffer_index_q;
  logic                     buffer_beat_q;
  line_data_t               buffer_data_q;
  line_mask_t               buffer_poison_q;

  assign snoop_read_hit = match(snp_read_addr_i, snoopable, addr_q);

  always_comb begin
    snoop_read_any   = snp_read_valid_i && |snoop_read_hit;
    snoop_read_index = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (snoop_read_hit[e]) begin
        snoop_read_index = index_t'(e);
      end
    end
  end

  always_comb begin
    send_any   = 1'b0;
    send_index = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (state_q[e] == ENTRY_DATA) begin
        send_any   = 1'b1;
        send_index = index_t'(e);
      end
    end
  end

  assign buffer_free_next = !buffer_valid_q || (fab_wdat_ready_i && buffer_beat_q);
  assign send_read = send_any && !snoop_read_any && !send_pending_q && buffer_free_next;
  assign ram_rd = snoop_read_any || send_read;
  assign ram_rd_index = snoop_read_any ? snoop_read_index : send_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_pending_q      <= 1'b0;
      snoop_hit_q          <= 1'b0;
      send_pending_q       <= 1'b0;
      send_pending_index_q <= '0;
    end else begin
      snoop_pending_q      <= snp_read_valid_i;
      snoop_hit_q          <= snoop_read_any;
      send_pending_q       <= send_read;
      send_pending_index_q <= send_index;
    end
  end

  assign snp_read_rsp_valid_o      = snoop_pending_q;
  assign snp_read_rsp_o.hit        = snoop_hit_q;
  assign snp_read_rsp_o.data_valid = snoop_hit_q;
  assign snp_read_rsp_o.data       = read_data;
  assign snp_read_rsp_o.poison     = read_poison;

  // ===========================================================================
  // Outgoing beats
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= 1'b0;
      buffer_index_q <= '0;
      buffer_beat_q  <= 1'b0;
    end else begin
      if (fab_wdat_valid_o && fab_wdat_ready_i) begin
        buffer_beat_q <= !buffer_beat_q;
        if (buffer_beat_q) begin
          buffer_valid_q <= 1'b0;
        end
      end
      if (send_pending_q) begin
        buffer_valid_q <= 1'b1;
        buffer_index_q <= send_pending_index_q;
        buffer_beat_q  <= 1'b0;
      end
    end
  end

  // A beat not yet offered is poisoned once its line is marked, from the
  // cycle in which the mark offer is judged
  logic [Entries-1:0] mark_now;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      mark_now[e] = marked_q[e] || (absorb && absorb_index_q == index_t'(e)) ||
          (absorb_next && absorb_next_index == index_t'(e));
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_pending_q) begin
      buffer_data_q   <= read_data;
      buffer_poison_q <= read_poison | {LineWords{mark_now[send_pending_index_q]}};
    end else if (fab_wdat_valid_o && fab_wdat_ready_i && !buffer_beat_q &&
                 mark_now[buffer_index_q]) begin
      buffer_poison_q[LineWords-1:HalfWords] <= '1;
    end
  end

  always_comb begin
    fab_wdat_o = '0;
    fab_wdat_o.snoop = 1'b0;
    fab_wdat_o.id = fab_id_t'(FabIdWbBase + int'(buffer_index_q));
    fab_wdat_o.beat = buffer_beat_q;
    fab_wdat_o.data   = buffer_beat_q ? buffer_data_q[LineBits-1:FabDataBits] :
                                        buffer_data_q[FabDataBits-1:0];
    fab_wdat_o.poison = buffer_beat_q ? buffer_poison_q[LineWords-1:HalfWords] :
                                        buffer_poison_q[HalfWords-1:0];
  end

  assign fab_wdat_valid_o = buffer_valid_q;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  logic   comp;
  index_t comp_index;
  logic   fatal;
  index_t fatal_index;
  logic   last_beat;

  assign comp = fab_comp_valid_i && int'(fab_comp_id_i) >= FabIdWbBase &&
                int'(fab_comp_id_i) < FabIdWbBase + Entries;
  assign comp_index = index_t'(int'(fab_comp_id_i) - FabIdWbBase);
  assign fatal = fab_fatal_valid_i && int'(fab_fatal_id_i) >= FabIdWbBase &&
                 int'(fab_fatal_id_i) < FabIdWbBase + Entries;
  assign fatal_index = index_t'(int'(fab_fatal_id_i) - FabIdWbBase);
  assign last_beat = fab_wdat_valid_o && fab_wdat_ready_i && buffer_beat_q;

  logic [Entries-1:0] done_now;
  logic [Entries-1:0] again;

  // A copy taken over in the cycle of its RSP_COMP or last beat is sent
  // again, so the take-over is used before again_q holds it
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      done_now[e] = (comp && comp_index == index_t'(e)) || (fatal && fatal_index == index_t'(e));
      again[e] = again_q[e] || (absorb && absorb_index_q == index_t'(e) && !marked_q[e] &&
                                state_q[e] != ENTRY_REQ);
    end
  end

  // Entries that free at this edge
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (last_beat && buffer_index_q == index_t'(e)) begin
        leaving[e] = (comp_q[e] || done_now[e]) && !again_q[e];
      end else begin
        leaving[e] = done_now[e] && state_q[e] == ENTRY_COMP && !again_q[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= '{default: ENTRY_FREE};
      kind_q   <= '{default: WB_KIND_FULL};
      addr_q   <= '0;
      comp_q   <= '0;
      marked_q <= '0;
      again_q  <= '0;
    end else begin
      if (alloc) begin
        state_q[free_index_q]  <= ENTRY_REQ;
        kind_q[free_index_q]   <= alloc_sel.kind;
        addr_q[free_index_q]   <= alloc_sel.addr;
        comp_q[free_index_q]   <= 1'b0;
        marked_q[free_index_q] <= 1'b0;
        again_q[free_index_q]  <= 1'b0;
      end

      if (absorb && !marked_q[absorb_index_q]) begin
        kind_q[absorb_index_q]   <= WB_KIND_FULL;
        marked_q[absorb_index_q] <= 1'b1;
        again_q[absorb_index_q]  <= state_q[absorb_index_q] != ENTRY_REQ;
      end

      if (req_taken) begin
        state_q[req_index_q] <= ENTRY_DATA;
      end

      if (send_read) begin
        state_q[send_index] <= ENTRY_SEND;
      end

      // A failed writeback completes like one that got its COMP. A copy
      // taken over after its REQ starts again as the line's WB_FULL.
      for (int unsigned e = 0; e < Entries; e++) begin
        if (last_beat && buffer_index_q == index_t'(e)) begin
          if (comp_q[e] || done_now[e]) begin
            state_q[e] <= again[e] ? ENTRY_REQ : ENTRY_FREE;
            comp_q[e]  <= 1'b0;
            again_q[e] <= 1'b0;
          end else begin
            state_q[e] <= ENTRY_COMP;
          end
        end else if (done_now[e]) begin
          if (state_q[e] == ENTRY_COMP) begin
            state_q[e] <= again[e] ? ENTRY_REQ : ENTRY_FREE;
            again_q[e] <= 1'b0;
          end else if (state_q[e] != ENTRY_FREE) begin
            comp_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Searches
  // ===========================================================================

  logic [SearchPorts-1:0] search_hit;
  logic [SearchPorts-1:0] search_hit_q;
  logic [            1:0] alloc_match_snoop;

  // A line being allocated in this cycle counts as in flight
  always_comb begin
    for (int unsigned port = 0; port < 2; port++) begin
      alloc_match_snoop[port] = alloc_valid_i[port] && alloc_i[port].addr == snp_lookup_addr_i;
    end
    for (int unsigned search = 0; search < SearchPorts; search++) begin
      search_hit[search] = |match(search_addr_i[search], valid, addr_q);
      for (int unsigned port = 0; port < 2; port++) begin
        if (alloc_valid_i[port] && alloc_i[port].addr == search_addr_i[search]) begin
          search_hit[search] = 1'b1;
        end
      end
    end
  end

  // The answer leaves a flop. Entries valid in the next cycle were valid or
  // offered in this one, so the answer misses no entry of that cycle. An
  // entry that frees at this edge still hits once, which only delays a miss.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_hit_q <= '0;
    end else begin
      search_hit_q <= search_hit;
    end
  end

  assign search_hit_o = search_hit_q;

  // ===========================================================================
  // Superseded entries
  // ===========================================================================

  // An entry whose line is stored to again in the L1 no longer holds the
  // newest copy, so it keeps going to the home node but answers no snoop. A
  // transactional store supersedes it only when its transaction commits.
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      snoopable[e] = valid[e] && !superseded_q[e];
    end
  end

  // The stores that wait for a clean copy set W before its entry exists and
  // reach the bank after it, so the copy's entry takes their thread as a
  // writer when it is allocated. A rollback in that cycle has dropped them.
  logic [Threads-1:0] copy_writer;

  assign copy_writer = (alloc && alloc_sel.kind == WB_KIND_KEEP_EXCL) ?
      copy_owner_i & ~flash_i.rollback : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      superseded_q  <= '0;
      spec_writer_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        for (int unsigned t = 0; t < Threads; t++) begin
          if (flash_i.commit[t] && spec_writer_q[e][t]) begin
            superseded_q[e] <= 1'b1;
          end
          if (flash_i.commit[t] || flash_i.rollback[t]) begin
            spec_writer_q[e][t] <= 1'b0;
          end
        end
        for (int unsigned port = 0; port < UpdatePorts; port++) begin
          if (update_all_valid_i[port] && update_all_i[port].kind == UPD_SET_WRITE &&
              valid[e] && update_all_i[port].addr == addr_q[e]) begin
            if (update_all_i[port].wr == '0) begin
              superseded_q[e] <= 1'b1;
            end else begin
              spec_writer_q[e] <= spec_writer_q[e] | update_all_i[port].wr;
            end
          end
        end
        if ((alloc || absorb) && write_index == index_t'(e)) begin
          superseded_q[e]  <= 1'b0;
          spec_writer_q[e] <= copy_writer;
        end
      end
    end
  end

  logic snoop_live;
  logic snoop_busy;
  logic snoop_lookup_hit_q;
  logic snoop_lookup_busy_q;

  // Busy counts superseded entries too, for the snoop plan of a clean line
  assign snoop_live = |match(snp_lookup_addr_i, snoopable, addr_q) || |alloc_match_snoop;
  assign snoop_busy = |match(snp_lookup_addr_i, valid, addr_q) || |alloc_match_snoop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_lookup_hit_q  <= 1'b0;
      snoop_lookup_busy_q <= 1'b0;
    end else begin
      snoop_lookup_hit_q  <= snp_lookup_valid_i && snoop_live;
      snoop_lookup_busy_q <= snp_lookup_valid_i && snoop_busy;
    end
  end

  assign snp_lookup_hit_o  = snoop_lookup_hit_q;
  assign snp_lookup_busy_o = snoop_lookup_busy_q;

  // ===========================================================================
  // Error events
  // ===========================================================================

  logic       read_done;
  line_addr_t read_addr_q;

  always_ff @(posedge clk_i) begin
    if (ram_rd) begin
      read_addr_q <= addr_q[ram_rd_index];
    end
  end

  assign read_done = send_pending_q || (snoop_pending_q && snoop_hit_q);

  // The log takes the address of the lowest word in error
  logic [$clog2(LineWords)-1:0] err_word;

  always_comb begin
    err_word = '0;
    for (int word = LineWords - 1; word >= 0; word--) begin
      if (read_uncorrectable[word] || read_corrected[word]) begin
        err_word = $clog2(LineWords)'(word);
      end
    end
  end

  // The event leaves from flops, because the decode of the buffer read and
  // the port's output delay do not fit in one cycle
  err_event_t err_event;
  logic       err_valid_q;
  err_event_t err_q;

  always_comb begin
    err_event            = '0;
    err_event.cls        = |read_uncorrectable ? ERR_WB_UE : ERR_DATA_CE;
    err_event.unit       = UNIT_WB;
    err_event.addr_valid = 1'b1;
    err_event.addr       = {read_addr_q, err_word, 3'b000};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= read_done && (|read_uncorrectable || |read_corrected);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_done) begin
      err_q <= err_event;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic   [Entries-1:0][Entries-1:0] same_line;
  index_t                            check_absorb_index_q;

  always_ff @(posedge clk_i) begin
    check_absorb_index_q <= absorb_index_q;
  end

  always_comb begin
    for (int unsigned a = 0; a < Entries; a++) begin
      for (int unsigned b = 0; b < Entries; b++) begin
        same_line[a][b] = a != b && valid[a] && valid[b] && addr_q[a] == addr_q[b];
      end
    end
  end

  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_one_writeback_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_line == '0);

  // A request not taken stays offered, except a WB_KEEP_EXCL over the
  // rollback window
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_valid_o && !fab_req_ready_i |=> (fab_req_valid_o && $stable(
      fab_req_o
  )) || ($past(
      fab_req_o.op
  ) == REQ_WB_KEEP_EXCL && mark_wait));

  a_req_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_valid_o |-> state_q[req_index_q] == ENTRY_REQ &&
      fab_req_o.op == kind_op(
      kind_q[req_index_q]
  ) && fab_req_o.addr == addr_q[req_index_q]);

  a_copy_held_after_rollback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_wait |-> !(fab_req_valid_o && fab_req_o.op == REQ_WB_KEEP_EXCL));

  a_wdat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_wdat_valid_o && !fab_wdat_ready_i |=> fab_wdat_valid_o && $stable(
      fab_wdat_o
  ));

  a_wdat_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_wdat_valid_o |-> state_q[buffer_index_q] == ENTRY_SEND);

  a_wdat_beats_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_wdat_valid_o && fab_wdat_ready_i && !buffer_beat_q |=> fab_wdat_valid_o &&
      buffer_beat_q && $stable(
      buffer_index_q
  ));

  a_alloc_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc_ready_o));

  // The ready answers the request of the cycle before, so a request that
  // stays offered keeps its payload
  a_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i[0] && !alloc_ready_o[0] |=> alloc_valid_i[0] && $stable(
      alloc_i[0]
  ));

  a_drain_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i[1] && !alloc_ready_o[1] |=> !alloc_valid_i[1] || $stable(
      alloc_i[1]
  ));

  for (genvar port = 0; port < 2; port++) begin : gen_ready_judged
    a_ready_judged :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_ready_o[port] |-> $past(
        alloc_valid_i[port] && !alloc_ready_o[port]
    ));
  end

  a_alloc_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !valid[free_index_q]);

  a_alloc_line_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !(|match(
      alloc_sel.addr, valid, addr_q
  )));

  a_absorb_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      absorb |-> valid[absorb_index_q] && addr_q[absorb_index_q] == alloc_i[0].addr);
  // A marked line's WB_FULL taken over by an entry always leaves
  a_absorbed_entry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) absorb |=> valid[check_absorb_index_q]);

  a_comp_for_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      comp |-> state_q[comp_index] != ENTRY_FREE);

  // The waiting stores are still outside the bank, so their thread cannot
  // commit as the copy takes its entry
  a_copy_writer_not_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (copy_writer & flash_i.commit) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
