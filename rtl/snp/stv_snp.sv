// =============================================================================
// stv_snp.sv : Snoop pipeline and conflict detection
// =============================================================================

module stv_snp
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg        = StvDefaultCfg,
    parameter type      fab_snp_t  = stv_pkg::fab_snp_t,
    parameter type      fab_srsp_t = stv_pkg::fab_srsp_t,
    parameter type      fab_wdat_t = stv_pkg::fab_wdat_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Snoops in, credits back
    input  logic     snp_valid_i,
    input  fab_snp_t snp_i,
    output logic     snp_credit_return_o,

    // Lookup on the snoop port (tag, state, victim buffer, signatures)
    output logic                         lookup_valid_o,
    output lookup_req_t                  lookup_req_o,
    input  lookup_rsp_t                  lookup_rsp_i,
    input  vb_lookup_rsp_t               vb_lookup_rsp_i,
    input  logic           [Threads-1:0] sig_hit_i,
    output logic                         wb_lookup_valid_o,
    output line_addr_t                   wb_lookup_addr_o,
    input  logic                         wb_lookup_hit_i,
    input  logic                         wb_lookup_busy_i,

    // Cross-pipe compares and interlocks
    input  inflight_t  [InflightSlots-1:0] inflight_i,
    input  line_lock_t [    LockSlots-1:0] mshr_lock_i,
    output line_lock_t [    LockSlots-1:0] lock_o,
    output set_lock_t  [    LockSlots-1:0] set_lock_o,
    output logic                           store_wake_o,

    // Conflicts
    input  thread_state_t [Threads-1:0] thread_state_i,
    input  flash_t                      flash_i,
    output logic                        abort_valid_o,
    output abort_req_t                  abort_o,

    // Action
    output logic           update_valid_o,
    output line_update_t   update_o,
    output logic           line_rd_valid_o,
    output line_read_req_t line_rd_o,
    input  logic           line_rd_ready_i,
    input  logic           line_rd_rsp_valid_i,
    // The corrected masks are counted where the words are decoded.
    // verilator lint_off UNUSEDSIGNAL
    input  line_read_rsp_t line_rd_rsp_i,
    output logic           vb_read_valid_o,
    output line_addr_t     vb_read_addr_o,
    input  logic           vb_read_ready_i,
    input  logic           vb_read_rsp_valid_i,
    input  line_read_rsp_t vb_read_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           wb_read_valid_o,
    output line_addr_t     wb_read_addr_o,
    input  logic           wb_read_rsp_valid_i,
    input  wb_search_rsp_t wb_read_rsp_i,

    // Responses
    output logic      srsp_valid_o,
    output fab_srsp_t srsp_o,
    input  logic      srsp_ready_i,
    output logic      sdat_valid_o,
    output fab_wdat_t sdat_o,
    input  logic      sdat_ready_i,
    output logic      retry_sent_o
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned Depth = Cfg.SnoopQueueDepth;
  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned SetBits = set_bits(Cfg);
  localparam logic [PtrBits-1:0] LastSlot = PtrBits'(Depth - 1);

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [Depth-1:0] slot_mask_t;

  // Steps of the answer, taken for the oldest snoop once its action is planned
  typedef enum logic [2:0] {
    ANS_IDLE  = 3'd0,
    ANS_READ  = 3'd1,
    ANS_DATA  = 3'd2,
    ANS_RESP  = 3'd3,
    ANS_BEAT0 = 3'd4,
    ANS_BEAT1 = 3'd5
  } answer_state_e;

  typedef enum logic [1:0] {
    SRC_NONE = 2'd0,
    SRC_L1   = 2'd1,
    SRC_VB   = 2'd2,
    SRC_WB   = 2'd3
  } data_source_e;

  typedef struct packed {
    logic       valid;
    seq_t       seq;
    logic       signature;
    line_addr_t addr;
  } pending_abort_t;

  if (Depth == 0 || Depth > LockSlots) begin : gen_depth_error
    $error("stv_snp: SnoopQueueDepth %0d outside 1 to %0d", Depth, LockSlots);
  end

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == LastSlot) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic line_locked(line_lock_t [LockSlots-1:0] locks, line_addr_t addr);
    logic hit;
    hit = 1'b0;
    for (int unsigned slot = 0; slot < LockSlots; slot++) begin
      hit |= locks[slot].valid && locks[slot].addr == addr;
    end
    return hit;
  endfunction

  // ===========================================================================
  // Snoop queue
  // ===========================================================================

  fab_snp_op_e                 entry_op_q        [Depth];
  snoop_id_t                   entry_id_q        [Depth];
  line_addr_t                  entry_addr_q      [Depth];
  fab_snp_op_e                 entry_op_d        [Depth];
  snoop_id_t                   entry_id_d        [Depth];
  line_addr_t                  entry_addr_d      [Depth];
  slot_mask_t                  entry_valid_q;
  slot_mask_t                  entry_looked_q;
  slot_mask_t                  entry_decided_q;
  slot_mask_t                  entry_retry_q;
  slot_mask_t                  entry_planned_q;
  slot_mask_t                  entry_released_q;
  slot_mask_t                  entry_responded_q;

  // Action planned by the second lookup
  data_source_e                entry_source_q    [Depth];
  slot_mask_t                  entry_update_q;
  slot_mask_t                  entry_poison_q;
  way_t                        entry_way_q       [Depth];
  data_source_e                entry_source_d    [Depth];
  slot_mask_t                  entry_update_d;
  slot_mask_t                  entry_poison_d;
  way_t                        entry_way_d       [Depth];

  ptr_t                        tail_q;
  ptr_t                        look_q;
  ptr_t                        head_q;

  logic                        push;
  logic                        lookup_issue;
  logic                        decide;
  logic                        respond;
  logic                        release_lock;
  logic                        free_head;

  // First lookup answers
  logic                        look_rsp_q;
  ptr_t                        look_rsp_index_q;
  logic          [Threads-1:0] decide_request;

  answer_state_e               answer_state_q;
  answer_state_e               answer_state_d;

  assign push = snp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      look_q <= '0;
      head_q <= '0;
    end else begin
      if (push) begin
        tail_q <= next_ptr(tail_q);
      end
      if (lookup_issue) begin
        look_q <= next_ptr(look_q);
      end
      if (free_head) begin
        head_q <= next_ptr(head_q);
      end
    end
  end

  always_comb begin
    entry_op_d   = entry_op_q;
    entry_id_d   = entry_id_q;
    entry_addr_d = entry_addr_q;
    if (push) begin
      entry_op_d[tail_q]   = snp_i.op;
      entry_id_d[tail_q]   = snp_i.id;
      entry_addr_d[tail_q] = snp_i.addr;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_op_q   <= entry_op_d;
    entry_id_q   <= entry_id_d;
    entry_addr_q <= entry_addr_d;
  end

  // ===========================================================================
  // Plan slot
  // ===========================================================================

  // Planning walks the queue in order from the head. Snoops that are planned
  // or answered RETRY are skipped, and the walk stops at one not yet decided.
  // A snoop can be planned in its decision cycle when that decision asks for
  // nothing. The snoop whose plan answers in this cycle is skipped as if it
  // were planned, and a plan made behind it is dropped at its own answer if
  // an older snoop is still unplanned then.
  logic       plan_valid;
  ptr_t       plan_index;
  slot_mask_t plan_older;
  line_addr_t plan_addr;
  logic       plan_same_line;
  logic       plan_mshr_locked;
  logic       plan_rsp_q;
  ptr_t       plan_rsp_index_q;

  always_comb begin
    ptr_t slot;
    logic found;
    plan_valid = 1'b0;
    plan_index = head_q;
    plan_older = '0;
    found      = 1'b0;
    slot       = head_q;
    for (int unsigned step = 0; step < Depth; step++) begin
      if (!found && entry_valid_q[slot]) begin
        if (!entry_planned_q[slot] && !entry_retry_q[slot] &&
            !(plan_rsp_q && plan_rsp_index_q == slot)) begin
          found      = 1'b1;
          plan_valid = entry_decided_q[slot] || (look_rsp_q && look_rsp_index_q == slot);
          plan_index = slot;
        end else begin
          plan_older[slot] = 1'b1;
        end
      end
      slot = next_ptr(slot);
    end
  end

  assign plan_addr = entry_addr_q[plan_index];

  // Snoops of one line act in queue order
  always_comb begin
    plan_same_line = 1'b0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (plan_older[slot] && !entry_released_q[slot] && entry_addr_q[slot] == plan_addr) begin
        plan_same_line = 1'b1;
      end
    end
  end

  assign plan_mshr_locked = line_locked(mshr_lock_i, plan_addr);

  // ===========================================================================
  // Lookup
  // ===========================================================================

  // The lookup leaves flops. A snoop is looked up in the cycle after it is
  // pushed, and a plan lookup is chosen one cycle ahead in a cycle without a
  // push, so it never meets a first lookup on the port.
  logic                     plan_go;
  logic                     lookup_valid_q;
  line_addr_t               lookup_addr_q;
  logic                     plan_lookup_q;
  ptr_t                     plan_lookup_index_q;
  logic       [Threads-1:0] inflight_read;
  logic       [Threads-1:0] inflight_write;

  logic       [Threads-1:0] inflight_read_q;
  logic       [Threads-1:0] inflight_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_issue        <= 1'b0;
      lookup_valid_q      <= 1'b0;
      lookup_addr_q       <= '0;
      plan_lookup_q       <= 1'b0;
      plan_lookup_index_q <= '0;
    end else begin
      lookup_issue        <= push;
      lookup_valid_q      <= push || plan_go;
      lookup_addr_q       <= push ? snp_i.addr : plan_addr;
      plan_lookup_q       <= plan_go;
      plan_lookup_index_q <= plan_index;
    end
  end

  assign lookup_valid_o    = lookup_valid_q;
  assign lookup_req_o.addr = lookup_addr_q;
  assign wb_lookup_valid_o = lookup_valid_q;
  assign wb_lookup_addr_o  = lookup_addr_q;

  // Core accesses between lookup and flop write count as R or W
  always_comb begin
    inflight_read  = '0;
    inflight_write = '0;
    for (int unsigned slot = 0; slot < InflightSlots; slot++) begin
      if (inflight_i[slot].valid && inflight_i[slot].tracked &&
          inflight_i[slot].addr == lookup_addr_q) begin
        if (inflight_i[slot].store) begin
          inflight_write[inflight_i[slot].thread] = 1'b1;
        end else begin
          inflight_read[inflight_i[slot].thread] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_rsp_q       <= 1'b0;
      look_rsp_index_q <= '0;
      plan_rsp_q       <= 1'b0;
      plan_rsp_index_q <= '0;
      inflight_read_q  <= '0;
      inflight_write_q <= '0;
    end else begin
      look_rsp_q       <= lookup_issue;
      look_rsp_index_q <= look_q;
      plan_rsp_q       <= plan_lookup_q;
      plan_rsp_index_q <= plan_lookup_index_q;
      inflight_read_q  <= lookup_issue ? inflight_read : '0;
      inflight_write_q <= lookup_issue ? inflight_write : '0;
    end
  end

  // ===========================================================================
  // Conflict decision
  // ===========================================================================

  fab_snp_op_e               rsp_op;
  line_addr_t                rsp_addr;
  logic        [Threads-1:0] conflict;
  logic        [Threads-1:0] hold;
  logic        [Threads-1:0] signature_only;
  logic                      rsp_unknown;
  logic                      decide_retry;
  logic        [Threads-1:0] check_request;
  logic                      check_valid;
  logic                      check_conflict;
  logic                      line_flashed;

  assign rsp_op   = plan_rsp_q ? entry_op_q[plan_rsp_index_q] : entry_op_q[look_rsp_index_q];
  assign rsp_addr = plan_rsp_q ? entry_addr_q[plan_rsp_index_q] : entry_addr_q[look_rsp_index_q];

  stv_snp_conflict u_conflict (
      .op_i            (rsp_op),
      .line_valid_i    (lookup_rsp_i.hit && lookup_rsp_i.state.valid),
      .line_read_i     (lookup_rsp_i.state.rd),
      .line_write_i    (lookup_rsp_i.state.wr),
      .vb_lookup_rsp_i (vb_lookup_rsp_i),
      .sig_hit_i       (sig_hit_i),
      .inflight_read_i (inflight_read_q),
      .inflight_write_i(inflight_write_q),
      .thread_state_i  (thread_state_i),
      .flash_i         (flash_i),
      .conflict_o      (conflict),
      .hold_o          (hold),
      .signature_only_o(signature_only)
  );

  // A tag parity error leaves the decision to the action, whose lookup comes
  // after the repair. A state word error is aborted by stv_txs itself.
  assign rsp_unknown = lookup_rsp_i.tag_error || lookup_rsp_i.state_error;

  // A snoop answered RETRY changes nothing, so only the escalated holder hears
  // of it, and that only to open its window.
  assign decide = look_rsp_q;
  assign decide_retry = !rsp_unknown && |hold;
  assign decide_request = rsp_unknown ? '0 : (decide_retry ? hold : conflict);

  // ===========================================================================
  // Abort requests
  // ===========================================================================

  // One pending request per thread, sent round robin. A later conflict with
  // the same transaction adds nothing, and one with a newer transaction
  // replaces the stale request.
  pending_abort_t [Threads-1:0] pending_q;
  pending_abort_t [Threads-1:0] pending_d;
  logic           [Threads-1:0] new_request;
  logic           [Threads-1:0] new_signature;
  logic           [Threads-1:0] pending_clear;
  logic           [Threads-1:0] pending_load;
  logic                         last_sent_q;
  logic                         last_sent_d;
  logic                         send_thread_d;
  logic                         abort_quiet;

  // Request flops
  logic                         abort_valid_q;
  thread_t                      abort_thread_q;
  seq_t                         abort_seq_q;
  logic                         abort_signature_q;
  line_addr_t                   abort_addr_q;

  assign new_request   = (decide ? decide_request : '0) | (check_valid ? check_request : '0);
  assign new_signature = signature_only & ~hold;

  assign abort_quiet   = !abort_valid_q;

  always_comb begin
    for (int unsigned thread = 0; thread < Threads; thread++) begin
      logic sent;
      logic ended;
      logic same_transaction;

      sent = abort_valid_q && (abort_thread_q == thread_t'(thread));
      ended = flash_i.commit[thread] || flash_i.rollback[thread] ||
          (thread_state_i[thread].doomed &&
           thread_state_i[thread].seq == pending_q[thread].seq);
      same_transaction = pending_q[thread].valid &&
          pending_q[thread].seq == thread_state_i[thread].seq;

      pending_clear[thread] = sent || ended;
      pending_load[thread] = new_request[thread] && !(same_transaction && !sent);

      pending_d[thread] = pending_q[thread];
      if (pending_clear[thread]) begin
        pending_d[thread].valid = 1'b0;
      end
      if (pending_load[thread]) begin
        pending_d[thread].valid     = 1'b1;
        pending_d[thread].seq       = thread_state_i[thread].seq;
        pending_d[thread].signature = new_signature[thread];
        pending_d[thread].addr      = rsp_addr;
      end
    end
  end

  // The next request is chosen from the next pending state, so that it
  // leaves flops in the cycle it would have been offered.
  assign last_sent_d = abort_valid_q ? abort_thread_q : last_sent_q;

  always_comb begin
    if (pending_d[0].valid && pending_d[1].valid) begin
      send_thread_d = !last_sent_d;
    end else begin
      send_thread_d = pending_d[1].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q         <= '0;
      last_sent_q       <= 1'b0;
      abort_valid_q     <= 1'b0;
      abort_thread_q    <= '0;
      abort_seq_q       <= '0;
      abort_signature_q <= 1'b0;
      abort_addr_q      <= '0;
    end else begin
      pending_q         <= pending_d;
      last_sent_q       <= last_sent_d;
      abort_valid_q     <= pending_d[0].valid || pending_d[1].valid;
      abort_thread_q    <= send_thread_d;
      abort_seq_q       <= pending_d[send_thread_d].seq;
      abort_signature_q <= pending_d[send_thread_d].signature;
      abort_addr_q      <= pending_d[send_thread_d].addr;
    end
  end

  assign abort_valid_o      = abort_valid_q;
  assign abort_o.thread     = abort_thread_q;
  assign abort_o.seq        = abort_seq_q;
  assign abort_o.cause      = CAUSE_CONFLICT_EXT;
  assign abort_o.signature  = abort_signature_q;
  assign abort_o.addr_valid = 1'b1;
  assign abort_o.addr       = abort_addr_q;

  // ===========================================================================
  // Action plan
  // ===========================================================================

  // The second lookup waits for every abort already requested to be flashed,
  // for a copy, eviction or swap-back of the line to settle, and for older
  // snoops of the line to change its flops. Its answer plans the action, and
  // the next snoop can be planned while this one is answered.
  logic                         line_present;
  logic                         line_copy;
  logic                         line_poisoned;
  data_source_e                 check_source;
  logic                         check_plan;
  logic                         check_retry;
  line_lock_t   [LockSlots-1:0] mshr_lock_q;
  line_addr_t                   rsp_plan_addr;
  logic                         rsp_mshr_locked;
  logic                         rsp_in_order;

  // A plan lookup is chosen only while no abort is pending or being asked
  // for, so the lookup cycle itself sees no abort request.
  assign plan_go = plan_valid && !plan_lookup_q && !push && abort_quiet && new_request == '0 &&
      !plan_mshr_locked && !plan_same_line;

  // An MSHR lock that rises in the lookup cycle is seen only from its
  // register, so the answer checks the locks of both its cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_lock_q <= '0;
    end else begin
      mshr_lock_q <= mshr_lock_i;
    end
  end

  assign rsp_plan_addr = entry_addr_q[plan_rsp_index_q];

  assign rsp_mshr_locked = line_locked(
      mshr_lock_q, rsp_plan_addr
  ) || line_locked(
      mshr_lock_i, rsp_plan_addr
  );

  // Every older snoop must be planned or answered RETRY by the answer
  always_comb begin
    ptr_t slot;
    logic reached;
    rsp_in_order = 1'b1;
    reached      = 1'b0;
    slot         = head_q;
    for (int unsigned step = 0; step < Depth; step++) begin
      if (slot == plan_rsp_index_q) begin
        reached = 1'b1;
      end
      if (!reached && entry_valid_q[slot] && !entry_planned_q[slot] && !entry_retry_q[slot]) begin
        rsp_in_order = 1'b0;
      end
      slot = next_ptr(slot);
    end
  end

  // What the line holds after any abort
  assign line_present = lookup_rsp_i.hit && lookup_rsp_i.state.valid;
  assign line_copy = line_present && lookup_rsp_i.state.wr == '0;
  assign line_poisoned = lookup_rsp_i.state.error;
  assign check_conflict = |conflict;

  // A flash at this edge changes what the lookup just read, so look again.
  // The state error flag covers every way of the set, so a plan that sees it
  // looks again once the failing word carries its error mark.
  assign line_flashed = |flash_i.commit || |flash_i.rollback;
  assign check_request = hold != '0 ? hold : conflict;

  // A clean line answers with data while any writeback of it is in flight,
  // superseded or not, so that an older copy held at the home node is
  // replaced. A superseded entry itself never answers with data.
  always_comb begin
    if (line_copy && (lookup_rsp_i.state.dirty || line_poisoned || wb_lookup_busy_i)) begin
      check_source = SRC_L1;
    end else if (vb_lookup_rsp_i.hit && vb_lookup_rsp_i.committed) begin
      check_source = SRC_VB;
    end else if (wb_lookup_hit_i) begin
      check_source = SRC_WB;
    end else begin
      check_source = SRC_NONE;
    end
  end

  // A plan that met an MSHR lock of its line, or that overtook an older
  // snoop, is dropped. A conflict found again waits for its abort and looks
  // once more.
  assign check_valid = plan_rsp_q && !lookup_rsp_i.tag_error && !lookup_rsp_i.state_error &&
      !line_flashed && !rsp_mshr_locked && rsp_in_order;
  assign check_plan = check_valid && !check_conflict;
  assign check_retry = check_valid && check_conflict && |hold;

  always_comb begin
    entry_source_d = entry_source_q;
    entry_update_d = entry_update_q;
    entry_poison_d = entry_poison_q;
    entry_way_d    = entry_way_q;
    if (check_plan) begin
      entry_source_d[plan_rsp_index_q] = check_source;
      entry_update_d[plan_rsp_index_q] = line_present;
      entry_poison_d[plan_rsp_index_q] = check_source == SRC_L1 && line_poisoned;
      entry_way_d[plan_rsp_index_q]    = lookup_rsp_i.way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_source_q <= '{default: SRC_NONE};
      entry_update_q <= '0;
      entry_poison_q <= '0;
      entry_way_q    <= '{default: '0};
    end else begin
      entry_source_q <= entry_source_d;
      entry_update_q <= entry_update_d;
      entry_poison_q <= entry_poison_d;
      entry_way_q    <= entry_way_d;
    end
  end

  // ===========================================================================
  // Entry flags
  // ===========================================================================

  logic       vb_read_lost;
  slot_mask_t entry_valid_d;
  slot_mask_t entry_looked_d;
  slot_mask_t entry_decided_d;
  slot_mask_t entry_retry_d;
  slot_mask_t entry_planned_d;
  slot_mask_t entry_released_d;
  slot_mask_t entry_responded_d;

  always_comb begin
    entry_valid_d     = entry_valid_q;
    entry_looked_d    = entry_looked_q;
    entry_decided_d   = entry_decided_q;
    entry_retry_d     = entry_retry_q;
    entry_planned_d   = entry_planned_q;
    entry_released_d  = entry_released_q;
    entry_responded_d = entry_responded_q;
    if (push) begin
      entry_valid_d[tail_q]     = 1'b1;
      entry_looked_d[tail_q]    = 1'b0;
      entry_decided_d[tail_q]   = 1'b0;
      entry_retry_d[tail_q]     = 1'b0;
      entry_planned_d[tail_q]   = 1'b0;
      entry_released_d[tail_q]  = 1'b0;
      entry_responded_d[tail_q] = 1'b0;
    end
    if (lookup_issue) begin
      entry_looked_d[look_q] = 1'b1;
    end
    if (decide) begin
      entry_decided_d[look_rsp_index_q] = 1'b1;
      entry_retry_d[look_rsp_index_q]   = decide_retry;
    end
    if (check_plan) begin
      entry_planned_d[plan_rsp_index_q] = 1'b1;
    end
    if (check_retry) begin
      entry_retry_d[plan_rsp_index_q] = 1'b1;
    end
    if (vb_read_lost) begin
      entry_planned_d[head_q] = 1'b0;
    end
    if (release_lock) begin
      entry_released_d[head_q] = 1'b1;
    end
    if (respond) begin
      entry_responded_d[head_q] = 1'b1;
    end
    if (free_head) begin
      entry_valid_d[head_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q     <= '0;
      entry_looked_q    <= '0;
      entry_decided_q   <= '0;
      entry_retry_q     <= '0;
      entry_planned_q   <= '0;
      entry_released_q  <= '0;
      entry_responded_q <= '0;
    end else begin
      entry_valid_q     <= entry_valid_d;
      entry_looked_q    <= entry_looked_d;
      entry_decided_q   <= entry_decided_d;
      entry_retry_q     <= entry_retry_d;
      entry_planned_q   <= entry_planned_d;
      entry_released_q  <= entry_released_d;
      entry_responded_q <= entry_responded_d;
    end
  end

  // ===========================================================================
  // Answer
  // ===========================================================================

  fab_snp_op_e  head_op;
  line_addr_t   head_addr;
  data_source_e head_source;
  logic         head_planned;
  logic         head_quick;
  logic         has_data_q;
  logic         has_data_d;
  logic         answer_data;
  line_data_t   line_data_q;
  line_mask_t   line_poison_q;
  logic         store_wake_q;
  logic         credit_return_q;
  logic         update_sent_q;
  logic         update_sent_d;

  // Output flops
  logic         srsp_valid_q;
  fab_srsp_op_e srsp_op_q;
  logic         update_valid_q;
  line_update_e update_kind_q;
  logic         line_rd_valid_q;
  logic         vb_read_valid_q;
  logic         wb_read_valid_q;
  logic         sdat_valid_q;
  logic         sdat_beat_q;
  snoop_id_t    answer_id_q;
  line_addr_t   answer_addr_q;
  way_t         answer_way_q;

  assign head_op = entry_op_q[head_q];
  assign head_addr = entry_addr_q[head_q];
  assign head_source = entry_source_q[head_q];
  assign head_planned = entry_valid_q[head_q] && (entry_planned_q[head_q] ||
      (entry_decided_q[head_q] && entry_retry_q[head_q]));

  // RETRY and answers without data leave straight from the plan
  assign head_quick = head_planned && (entry_retry_q[head_q] || head_source == SRC_NONE);

  // A committed entry taken by its drain between plan and read is looked up
  // again, and then found in the writeback buffer. The victim buffer answers
  // a read in the cycle after it is offered.
  logic vb_read_asked_q;

  assign vb_read_lost = answer_state_q == ANS_READ && head_source == SRC_VB && vb_read_asked_q &&
      !vb_read_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_read_asked_q <= 1'b0;
    end else begin
      vb_read_asked_q <= vb_read_valid_q && !vb_read_ready_i && !vb_read_lost;
    end
  end

  always_comb begin
    answer_state_d = answer_state_q;
    unique case (answer_state_q)
      ANS_IDLE: begin
        if (head_planned && !head_quick) begin
          answer_state_d = ANS_READ;
        end
      end
      ANS_READ: begin
        unique case (head_source)
          SRC_L1:  answer_state_d = line_rd_ready_i ? ANS_DATA : ANS_READ;
          SRC_VB: begin
            if (vb_read_ready_i) begin
              answer_state_d = ANS_DATA;
            end else if (vb_read_asked_q) begin
              answer_state_d = ANS_IDLE;
            end
          end
          default: answer_state_d = ANS_DATA;
        endcase
      end
      ANS_DATA: begin
        unique case (head_source)
          SRC_L1: begin
            if (line_rd_rsp_valid_i) begin
              answer_state_d = ANS_RESP;
            end
          end
          SRC_VB: begin
            if (vb_read_rsp_valid_i) begin
              answer_state_d = ANS_RESP;
            end
          end
          default: begin
            if (wb_read_rsp_valid_i) begin
              answer_state_d = (wb_read_rsp_i.hit && !wb_read_rsp_i.data_valid) ? ANS_READ :
                  ANS_RESP;
            end
          end
        endcase
      end
      ANS_RESP: begin
        if (srsp_ready_i) begin
          answer_state_d = has_data_q ? ANS_BEAT0 : ANS_IDLE;
        end
      end
      ANS_BEAT0: begin
        if (sdat_ready_i) begin
          answer_state_d = ANS_BEAT1;
        end
      end
      ANS_BEAT1: begin
        if (sdat_ready_i) begin
          answer_state_d = ANS_IDLE;
        end
      end
      default: answer_state_d = ANS_IDLE;
    endcase
  end

  assign respond = srsp_valid_q && srsp_ready_i;
  assign answer_data = answer_state_q == ANS_RESP && has_data_q;
  assign release_lock = respond;
  assign free_head = (respond && !answer_data) || (answer_state_q == ANS_BEAT1 && sdat_ready_i);

  // A miss in the writeback buffer answers without data
  always_comb begin
    has_data_d = has_data_q;
    if (answer_state_q == ANS_IDLE) begin
      has_data_d = 1'b1;
    end
    if (answer_state_q == ANS_DATA && head_source == SRC_WB && wb_read_rsp_valid_i &&
        !wb_read_rsp_i.hit) begin
      has_data_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_state_q  <= ANS_IDLE;
      has_data_q      <= 1'b0;
      store_wake_q    <= 1'b0;
      credit_return_q <= 1'b0;
    end else begin
      answer_state_q  <= answer_state_d;
      has_data_q      <= has_data_d;
      store_wake_q    <= release_lock;
      credit_return_q <= free_head;
    end
  end

  // Line buffer. The second beat is moved down once the first is taken, so
  // the data port leaves the flops without a beat select.
  always_ff @(posedge clk_i) begin
    if (answer_state_q == ANS_DATA) begin
      if (head_source == SRC_L1 && line_rd_rsp_valid_i) begin
        line_data_q   <= line_rd_rsp_i.data;
        line_poison_q <= line_rd_rsp_i.poison | {LineWords{entry_poison_q[head_q]}};
      end else if (head_source == SRC_VB && vb_read_rsp_valid_i) begin
        line_data_q   <= vb_read_rsp_i.data;
        line_poison_q <= vb_read_rsp_i.poison;
      end else if (head_source == SRC_WB && wb_read_rsp_valid_i) begin
        line_data_q   <= wb_read_rsp_i.data;
        line_poison_q <= wb_read_rsp_i.poison;
      end
    end else if (answer_state_q == ANS_BEAT0 && sdat_ready_i) begin
      line_data_q[FabDataBits-1:0]    <= line_data_q[LineBits-1:FabDataBits];
      line_poison_q[FabBeatWords-1:0] <= line_poison_q[LineWords-1:FabBeatWords];
    end
  end

  // State change, in the first cycle the response is offered. The line lock
  // stays up until the response leaves, so no reader meets the early change.
  assign update_sent_d = (update_sent_q || update_valid_q) && !respond;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_sent_q <= 1'b0;
    end else begin
      update_sent_q <= update_sent_d;
    end
  end

  // RETRY event to RAS
  logic retry_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_sent_q <= 1'b0;
    end else begin
      retry_sent_q <= respond && entry_retry_q[head_q];
    end
  end

  // ===========================================================================
  // Output flops
  // ===========================================================================

  // The answer ports leave flops. Each flop is loaded from the state that the
  // queue, the head and the answer take at this edge, so that every port
  // keeps its cycle.
  typedef struct packed {
    fab_snp_op_e  op;
    snoop_id_t    id;
    line_addr_t   addr;
    data_source_e source;
    way_t         way;
    logic         planned;
    logic         retry;
    logic         update;
    logic         poison;
  } head_entry_t;

  head_entry_t slot_next    [Depth];
  head_entry_t head_next;
  logic        next_quick;
  logic        srsp_valid_d;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      slot_next[slot].op = entry_op_d[slot];
      slot_next[slot].id = entry_id_d[slot];
      slot_next[slot].addr = entry_addr_d[slot];
      slot_next[slot].source = entry_source_d[slot];
      slot_next[slot].way = entry_way_d[slot];
      slot_next[slot].planned = entry_valid_d[slot] && (entry_planned_d[slot] ||
          (entry_decided_d[slot] && entry_retry_d[slot]));
      slot_next[slot].retry = entry_retry_d[slot];
      slot_next[slot].update = entry_update_d[slot];
      slot_next[slot].poison = entry_poison_d[slot];
    end
  end

  // The head moves on late in the cycle, so it picks one of two entries last
  assign head_next = free_head ? slot_next[next_ptr(head_q)] : slot_next[head_q];

  assign next_quick = head_next.planned && (head_next.retry || head_next.source == SRC_NONE);
  assign srsp_valid_d = (answer_state_d == ANS_IDLE && next_quick) || answer_state_d == ANS_RESP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srsp_valid_q    <= 1'b0;
      srsp_op_q       <= SRSP_ACK;
      update_valid_q  <= 1'b0;
      update_kind_q   <= UPD_DOWNGRADE;
      line_rd_valid_q <= 1'b0;
      vb_read_valid_q <= 1'b0;
      wb_read_valid_q <= 1'b0;
      sdat_valid_q    <= 1'b0;
      sdat_beat_q     <= 1'b0;
      answer_id_q     <= '0;
      answer_addr_q   <= '0;
      answer_way_q    <= '0;
    end else begin
      srsp_valid_q <= srsp_valid_d;
      if (head_next.retry) begin
        srsp_op_q <= SRSP_RETRY;
      end else if (answer_state_d == ANS_RESP && has_data_d) begin
        srsp_op_q <= SRSP_ACK_DATA;
      end else begin
        srsp_op_q <= SRSP_ACK;
      end
      update_valid_q <= srsp_valid_d && !update_sent_d && head_next.update && !head_next.retry;
      update_kind_q <= (head_next.op == SNP_INV || head_next.poison) ? UPD_INVALIDATE :
          UPD_DOWNGRADE;
      line_rd_valid_q <= answer_state_d == ANS_READ && head_next.source == SRC_L1;
      vb_read_valid_q <= answer_state_d == ANS_READ && head_next.source == SRC_VB;
      wb_read_valid_q <= answer_state_d == ANS_READ && head_next.source == SRC_WB;
      sdat_valid_q <= answer_state_d == ANS_BEAT0 || answer_state_d == ANS_BEAT1;
      sdat_beat_q <= answer_state_d == ANS_BEAT1;
      answer_id_q <= head_next.id;
      answer_addr_q <= head_next.addr;
      answer_way_q <= head_next.way;
    end
  end

  // Data reads
  assign line_rd_valid_o = line_rd_valid_q;
  assign line_rd_o.kind = LINE_RD_SNOOP;
  assign line_rd_o.set = set_t'(answer_addr_q[SetBits-1:0]);
  assign line_rd_o.way = answer_way_q;
  assign line_rd_o.addr = answer_addr_q;

  assign vb_read_valid_o = vb_read_valid_q;
  assign vb_read_addr_o = answer_addr_q;

  assign wb_read_valid_o = wb_read_valid_q;
  assign wb_read_addr_o = answer_addr_q;

  // State change
  assign update_valid_o = update_valid_q;
  assign update_o.kind = update_kind_q;
  assign update_o.set = set_t'(answer_addr_q[SetBits-1:0]);
  assign update_o.way = answer_way_q;
  assign update_o.thread = '0;
  assign update_o.addr = answer_addr_q;
  assign update_o.excl = 1'b0;
  assign update_o.dirty = 1'b0;
  assign update_o.rd = '0;
  assign update_o.wr = '0;

  // Responses
  assign srsp_valid_o = srsp_valid_q;
  assign srsp_o.op = srsp_op_q;
  assign srsp_o.id = answer_id_q;

  assign sdat_valid_o = sdat_valid_q;
  assign sdat_o.snoop = 1'b1;
  assign sdat_o.id = fab_id_t'(answer_id_q);
  assign sdat_o.beat = sdat_beat_q;
  assign sdat_o.data = line_data_q[FabDataBits-1:0];
  assign sdat_o.poison = line_poison_q[FabBeatWords-1:0];

  assign retry_sent_o = retry_sent_q;
  assign snp_credit_return_o = credit_return_q;
  assign store_wake_o = store_wake_q;

  // ===========================================================================
  // Interlocks
  // ===========================================================================

  // A copy, eviction or swap-back that already holds its line lock changes
  // its flops only outside a set lock, and the action of a snoop to that line
  // waits for it. The set lock therefore yields to an MSHR lock in its set,
  // except for a snoop between its plan lookup and its state change.
  //
  // The set lock leaves flops and stv_mshr registers it once more, so it is
  // raised from the lookup cycle of the snoop and from the plan lookup cycle,
  // one cycle ahead of the cycles it covers. It yields one cycle after an
  // MSHR lock of its set rises and returns one cycle after the last one drops.
  slot_mask_t mshr_in_set;
  slot_mask_t acting_d;
  slot_mask_t set_claim_d;
  set_lock_t [LockSlots-1:0] set_lock_q;

  always_comb begin
    mshr_in_set = '0;
    acting_d    = '0;
    set_claim_d = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      set_t slot_set;
      slot_set = (push && tail_q == ptr_t'(slot)) ? set_t'(snp_i.addr[SetBits-1:0]) :
          set_t'(entry_addr_q[slot][SetBits-1:0]);
      for (int unsigned lock = 0; lock < LockSlots; lock++) begin
        if (mshr_lock_i[lock].valid && set_t'(mshr_lock_i[lock].addr[SetBits-1:0]) == slot_set) begin
          mshr_in_set[slot] = 1'b1;
        end
      end
      acting_d[slot] = (plan_go && plan_index == ptr_t'(slot)) ||
          (plan_lookup_q && plan_lookup_index_q == ptr_t'(slot)) ||
          (entry_planned_d[slot] && !entry_retry_d[slot] && !entry_released_d[slot]);
      set_claim_d[slot] = entry_valid_d[slot] && !entry_released_d[slot] &&
          (entry_looked_d[slot] || (push && tail_q == ptr_t'(slot)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_lock_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        set_lock_q[slot].valid <= set_claim_d[slot] && (acting_d[slot] || !mshr_in_set[slot]);
        set_lock_q[slot].set <= (push && tail_q == ptr_t'(slot)) ?
            set_t'(snp_i.addr[SetBits-1:0]) : set_t'(entry_addr_q[slot][SetBits-1:0]);
      end
    end
  end

  always_comb begin
    lock_o     = '0;
    set_lock_o = set_lock_q;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      lock_o[slot].valid = entry_valid_q[slot] && entry_looked_q[slot] && !entry_released_q[slot];
      lock_o[slot].addr  = entry_addr_q[slot];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET

  a_queue_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_valid_i |-> !entry_valid_q[tail_q]);

  a_queue_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_head |-> entry_valid_q[head_q]);

  a_lookup_never_stalls :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_q[look_q] && !entry_looked_q[look_q] |-> lookup_issue && lookup_valid_o &&
      lookup_req_o.addr == entry_addr_q[look_q]);

  a_decision_follows_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_issue |=> decide && entry_looked_q[look_rsp_index_q]);

  a_plan_after_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      plan_go |-> entry_valid_q[plan_index] && (entry_decided_q[plan_index] ||
      decide && look_rsp_index_q == plan_index) && !entry_planned_q[plan_index] &&
      !entry_retry_q[plan_index]);

  a_plan_line_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_go |-> !plan_same_line);

  a_plan_lookup_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      plan_lookup_q |-> lookup_valid_o && !lookup_issue &&
      lookup_req_o.addr == entry_addr_q[plan_lookup_index_q]);

  a_plan_lookup_no_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_lookup_q |-> abort_quiet);

  // A plan is taken only if no MSHR lock covered its line in its lookup cycle
  // or in its answer cycle
  a_plan_outside_mshr_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_plan |-> !line_locked(
      $past(mshr_lock_i), rsp_plan_addr
  ) && !line_locked(
      mshr_lock_i, rsp_plan_addr
  ));

  a_one_response_per_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      respond |-> entry_valid_q[head_q] && !entry_responded_q[head_q]);

  a_response_before_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_head |-> entry_responded_q[head_q] || respond);

  a_response_after_plan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      respond && !entry_retry_q[head_q] |-> entry_planned_q[head_q]);

  a_one_action_per_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o |-> srsp_valid_o && !entry_retry_q[head_q] && !update_sent_q);

  a_update_before_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      respond && entry_update_q[head_q] && !entry_retry_q[head_q] |-> update_valid_o ||
      update_sent_q);

  a_lock_held_to_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_state_q inside {ANS_READ, ANS_DATA, ANS_RESP} || (head_quick &&
      !entry_retry_q[head_q]) |-> lock_o[head_q].valid);

  a_lock_from_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (update_valid_o || line_rd_valid_o || vb_read_valid_o) |-> lock_o[head_q].valid);

  a_set_lock_while_acting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_state_q inside {ANS_READ, ANS_DATA} |-> set_lock_o[head_q].valid);

  a_set_lock_while_planning :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      plan_rsp_q |-> set_lock_o[plan_rsp_index_q].valid);

  a_set_lock_at_plan_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      plan_lookup_q |-> set_lock_o[plan_lookup_index_q].valid);

  a_retry_changes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      srsp_valid_o && srsp_o.op == SRSP_RETRY |-> !update_valid_o && !answer_data);

  a_data_after_ack_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sdat_valid_o |-> entry_responded_q[head_q]);

  // stv_abt judges a held request by the window of the cycle before it
  // arrives, so it must leave in the cycle after its decision
  for (genvar thread = 0; thread < Threads; thread++) begin : gen_hold_timing
    a_hold_sent_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_load[thread] && hold[thread] |=>
        abort_valid_o && abort_o.thread == thread_t'(thread));
  end

  a_abort_only_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_valid_o |-> abort_o.cause == CAUSE_CONFLICT_EXT && abort_o.addr_valid);

  a_srsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      srsp_valid_o && !srsp_ready_i |=> srsp_valid_o && $stable(
      srsp_o
  ));

  a_sdat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sdat_valid_o && !sdat_ready_i |=> sdat_valid_o && $stable(
      sdat_o
  ));

  a_line_read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_rd_valid_o && !line_rd_ready_i |=> line_rd_valid_o && $stable(
      line_rd_o
  ));

  // Output flops against the values they replace
  logic send_thread;

  assign send_thread = (pending_q[0].valid && pending_q[1].valid) ? !last_sent_q :
      pending_q[1].valid;

  a_abort_valid_flop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_valid_o == (pending_q[0].valid || pending_q[1].valid));

  a_abort_flop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_valid_o |-> abort_o.thread == send_thread &&
      abort_o.seq == pending_q[send_thread].seq &&
      abort_o.signature == pending_q[send_thread].signature &&
      abort_o.addr == pending_q[send_thread].addr);

  a_srsp_valid_flop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      srsp_valid_o == ((answer_state_q == ANS_IDLE && head_quick) || answer_state_q == ANS_RESP));

  a_srsp_op_flop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      srsp_o.op == (entry_retry_q[head_q] ? SRSP_RETRY : (answer_data ? SRSP_ACK_DATA : SRSP_ACK)));

  a_update_valid_flop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_o == (srsp_valid_o && !update_sent_q && entry_update_q[head_q] &&
      !entry_retry_q[head_q]));

  a_read_valid_flop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_rd_valid_o == (answer_state_q == ANS_READ && head_source == SRC_L1) &&
      vb_read_valid_o == (answer_state_q == ANS_READ && head_source == SRC_VB) &&
      wb_read_valid_o == (answer_state_q == ANS_READ && head_source == SRC_WB));

  a_sdat_valid_flop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sdat_valid_o == (answer_state_q == ANS_BEAT0 || answer_state_q == ANS_BEAT1) &&
      sdat_o.beat == (answer_state_q == ANS_BEAT1));

  // The head copies are undefined until the head slot is first written
  a_head_flop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_q[head_q] |-> answer_id_q == entry_id_q[head_q] &&
      answer_addr_q == head_addr && answer_way_q == entry_way_q[head_q] &&
      update_o.kind == ((head_op == SNP_INV || entry_poison_q[head_q]) ? UPD_INVALIDATE :
      UPD_DOWNGRADE));

  a_second_beat_moved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_state_q == ANS_BEAT0 && sdat_ready_i |=>
      sdat_o.data == $past(
      line_data_q[LineBits-1:FabDataBits]
  ) && sdat_o.poison == $past(
      line_poison_q[LineWords-1:FabBeatWords]
  ));

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
