// =============================================================================
// stv_req_store_pipe.sv : Store port, store queues and S0 to S2
// =============================================================================

module stv_req_store_pipe
  import stv_pkg::*;
  import stv_req_pkg::*;
#(
    parameter stv_cfg_t Cfg         = StvDefaultCfg,
    parameter type      store_req_t = stv_pkg::store_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Core store port
    input  logic                     st_req_valid_i,
    output logic       [Threads-1:0] st_req_ready_o,
    input  store_req_t               st_req_i,

    // TX operations
    output logic                        txop_valid_o,
    output txop_req_t                   txop_o,
    input  logic                        txop_ready_i,
    input  logic          [Threads-1:0] txop_done_i,
    input  thread_state_t [Threads-1:0] thread_state_i,
    input  flash_t                      flash_i,

    // Lookup, update and abort
    output logic                         lookup_valid_o,
    output lookup_req_t                  lookup_req_o,
    input  lookup_rsp_t                  lookup_rsp_i,
    input  vb_lookup_rsp_t               vb_lookup_rsp_i,
    input  logic           [Threads-1:0] sig_hit_i,
    output logic                         update_valid_o,
    output line_update_t                 update_o,
    output logic                         abort_valid_o,
    output abort_req_t                   abort_o,

    // Miss, wake and clean copy
    output logic       miss_valid_o,
    output miss_req_t  miss_o,
    input  logic       miss_accept_i,
    input  wake_set_t  store_wake_i,
    input  logic       line_wake_valid_i,
    input  line_addr_t line_wake_addr_i,
    input  logic       mshr_line_valid_i,
    input  line_addr_t mshr_line_addr_i,
    output logic       copy_valid_o,
    output copy_req_t  copy_o,
    input  logic       copy_ready_i,
    input  logic       copy_done_i,
    output logic       copy_live_o,

    // Copy-pending lines, kept valid by a rollback
    output copy_keep_t [CopyKeepSlots-1:0] copy_keep_o,
    output logic       [      Threads-1:0] copy_owner_o,

    // Line of S1 against loads waiting for a wake, answered for S2
    output thread_t    pending_thread_o,
    output line_addr_t pending_line_o,
    input  logic       pending_load_i,

    // Interlocks and cross-pipe state
    input  line_lock_t   [LockSlots-1:0]                          mshr_lock_i,
    input  line_lock_t   [LockSlots-1:0]                          snp_lock_i,
    input  load_probe_t  [          1:0]                          load_t1_i,
    input  load_probe_t  [          1:0]                          load_t2_i,
    // Registered line updates of the load pipes, which reach the flops an
    // edge later
    input  logic         [          1:0]                          ld_update_valid_i,
    input  line_update_t [          1:0]                          ld_update_i,
    output store_probe_t                                          store_probe_o,
    output queue_view_t  [  Threads-1:0][Cfg.StoreQueueDepth-1:0] queue_view_o,
    output logic         [  Threads-1:0]                          queue_empty_o,
    output inflight_t                                             inflight_s1_o,
    output inflight_t                                             inflight_s2_o,

    // Store data buffer and its ECC abort requests
    input  logic       ecc_abort_valid_i,
    input  thread_t    ecc_abort_thread_i,
    input  line_addr_t ecc_abort_line_i,
    output logic       ecc_abort_taken_o,
    output logic       sdb_push_valid_o,
    output sdb_push_t  sdb_push_o,
    input  logic       sdb_ready_i,
    output copy_keep_t sdb_release_o
);

  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned QueueDepth = Cfg.StoreQueueDepth;

  typedef struct packed {
    thread_t      thread;
    store_entry_t entry;
    logic         bypassed;
  } stage1_t;

  typedef struct packed {
    thread_t            thread;
    store_entry_t       entry;
    logic               hit;
    way_t               way;
    line_state_t        state;
    logic               tag_error;
    vb_lookup_rsp_t     vb;
    logic [Threads-1:0] sig;
    logic               locked;
    logic               stop;
    logic               copy;
    logic               installed;
    logic [Threads-1:0] read;
    logic               dropped;
    logic               bypassed;
  } stage2_t;

  typedef struct packed {
    logic       constrained;
    store_op_e  op;
    logic [7:0] code;
  } txop_slot_t;

  // ===========================================================================
  // Core port and queues
  // ===========================================================================

  logic         [Threads-1:0] queue_full;
  logic         [Threads-1:0] queue_push;
  logic         [Threads-1:0] issue_valid;
  logic         [Threads-1:0] issue_open;
  logic         [Threads-1:0] caught_up;
  store_entry_t [Threads-1:0] issue_entry;
  logic         [Threads-1:0] issue;
  logic         [Threads-1:0] pop;
  logic         [Threads-1:0] rewind;
  logic         [Threads-1:0] park;
  wake_set_t                  park_wake;
  wake_set_t                  queue_wake;
  logic                       copy_drop;
  logic                       park_woken;
  logic                       park_line;
  logic                       park_level;
  logic         [Threads-1:0] level_clear;
  logic                       miss_sent_q;
  logic                       refused;
  thread_t                    refused_thread_q;
  logic         [Threads-1:0] flush;
  logic         [Threads-1:0] queue_tracked_q;
  txop_slot_t   [Threads-1:0] txop_q;
  logic         [Threads-1:0] txop_pending_q;
  logic         [Threads-1:0] txop_sent_q;
  store_entry_t               push_entry;
  logic                       accept;

  for (genvar t = 0; t < Threads; t++) begin : gen_ready
    assign st_req_ready_o[t] = rst_ni && !queue_full[t] && !txop_pending_q[t];
  end

  assign accept = st_req_valid_i && st_req_ready_o[st_req_i.thread];

  always_comb begin
    push_entry.addr = st_req_i.addr;
    push_entry.data = st_req_i.data;
    push_entry.mask = st_req_i.mask;
    push_entry.tracked = thread_state_i[st_req_i.thread].active
                         && !thread_state_i[st_req_i.thread].suspended;
    push_entry.seq = thread_state_i[st_req_i.thread].seq;
  end

  for (genvar t = 0; t < Threads; t++) begin : gen_queue
    assign queue_push[t] = accept && st_req_i.thread == thread_t'(t) && st_req_i.op == OP_ST;

    // A rollback drops the queue when it holds tracked stores
    assign flush[t] = flash_i.rollback[t] && queue_tracked_q[t] && !queue_empty_o[t];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queue_tracked_q[t] <= 1'b0;
      end else if (queue_push[t]) begin
        queue_tracked_q[t] <= push_entry.tracked;
      end
    end

    stv_req_store_queue #(
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .push_i           (queue_push[t]),
        .push_entry_i     (push_entry),
        .full_o           (queue_full[t]),
        .empty_o          (queue_empty_o[t]),
        .issue_valid_o    (issue_valid[t]),
        .caught_up_o      (caught_up[t]),
        .issue_entry_o    (issue_entry[t]),
        .issue_i          (issue[t]),
        .pop_i            (pop[t]),
        .rewind_i         (rewind[t]),
        .park_i           (park[t]),
        .park_wake_i      (park_wake),
        .park_woken_i     (park_woken),
        .wake_i           (queue_wake),
        .flush_i          (flush[t]),
        .park_line_i      (park_line),
        .park_level_i     (park_level),
        .level_clear_i    (level_clear[t]),
        .refused_i        (refused && refused_thread_q == thread_t'(t)),
        .line_wake_valid_i(mshr_line_valid_i),
        .line_wake_addr_i (mshr_line_addr_i),
        .view_o           (queue_view_o[t])
    );
  end

  // ===========================================================================
  // TX operations
  // ===========================================================================

  // A TX operation waits in its slot until every earlier store of its
  // thread is performed. The thread's ready stays low until the answer.
  logic    [Threads-1:0] txop_candidate;
  logic                  txop_current_valid_q;
  thread_t               txop_current_q;
  thread_t               txop_pick;
  logic                  txop_last_q;

  for (genvar t = 0; t < Threads; t++) begin : gen_txop
    assign txop_candidate[t] = txop_pending_q[t] && !txop_sent_q[t] && queue_empty_o[t];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        txop_pending_q[t] <= 1'b0;
        txop_sent_q[t] <= 1'b0;
      end else begin
        if (accept && st_req_i.thread == thread_t'(t) && st_req_i.op != OP_ST) begin
          txop_pending_q[t] <= 1'b1;
        end else if (txop_done_i[t]) begin
          txop_pending_q[t] <= 1'b0;
        end
        if (txop_done_i[t]) begin
          txop_sent_q[t] <= 1'b0;
        end else if (txop_valid_o && txop_ready_i && txop_o.thread == thread_t'(t)) begin
          txop_sent_q[t] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (accept && st_req_i.thread == thread_t'(t) && st_req_i.op != OP_ST) begin
        txop_q[t].op <= st_req_i.op;
        txop_q[t].constrained <= st_req_i.constrained;
        txop_q[t].code <= st_req_i.code;
      end
    end
  end

  always_comb begin
    if (txop_candidate[0] && txop_candidate[1]) begin
      txop_pick = !txop_last_q;
    end else begin
      txop_pick = txop_candidate[1];
    end
  end

  thread_t txop_thread;
  assign txop_thread = txop_current_valid_q ? txop_current_q : txop_pick;
  assign txop_valid_o = txop_current_valid_q || |txop_candidate;
  assign txop_o.thread = txop_thread;
  assign txop_o.op = txop_q[txop_thread].op;
  assign txop_o.constrained = txop_q[txop_thread].constrained;
  assign txop_o.code = txop_q[txop_thread].code;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txop_current_valid_q <= 1'b0;
      txop_current_q <= 1'b0;
      txop_last_q <= 1'b0;
    end else if (txop_valid_o) begin
      txop_current_valid_q <= !txop_ready_i;
      txop_current_q <= txop_thread;
      if (txop_ready_i) begin
        txop_last_q <= txop_thread;
      end
    end
  end

  // ===========================================================================
  // Copy-pending lines
  // ===========================================================================

  localparam int unsigned CopyRequests = CopyKeepSlots - 1;

  logic      [CopyRequests-1:0] copy_valid_q;
  copy_req_t [CopyRequests-1:0] copy_q;
  thread_t   [CopyRequests-1:0] copy_thread_q;
  logic                         engine_valid_q;
  logic                         engine_done_q;
  copy_req_t                    engine_q;
  thread_t                      engine_thread_q;
  logic                         engine_locked;

  function automatic logic copy_requested(line_addr_t addr, thread_t owner);
    logic found;
    found = 1'b0;
    for (int unsigned r = 0; r < CopyRequests; r++) begin
      found |= copy_valid_q[r] && copy_q[r].addr == addr && copy_thread_q[r] == owner;
    end
    return found;
  endfunction

  // The owner's tracked stores to the line of the copy engine pass its lock
  function automatic logic copy_held(line_addr_t addr, thread_t owner, logic tracked);
    return tracked && engine_valid_q && engine_q.addr == addr && engine_thread_q == owner;
  endfunction

  // ===========================================================================
  // S0: thread choice and tag lookup
  // ===========================================================================

  logic                       s1_valid_q;
  stage1_t                    s1_q;
  logic                       s2_valid_q;
  stage2_t                    s2_q;
  logic                       last_q;
  logic         [Threads-1:0] hold;
  thread_t                    pick;
  logic                       issue_any;
  logic                       bypass;
  logic                       s0_valid;
  thread_t                    s0_thread;
  store_entry_t               s0_entry;
  logic         [Threads-1:0] kill;

  // A thread whose store S2 may park issues nothing in that cycle. The store
  // it would issue stays queued instead of being killed, and the other
  // thread gets the lookup. The hold is taken from S2 flops only, so it also
  // holds a store that S2 drops or runs again.
  assign issue_open = issue_valid & ~hold;

  always_comb begin
    if (issue_open[0] && issue_open[1]) begin
      pick = !last_q;
    end else begin
      pick = issue_open[1];
    end
  end

  // A store whose thread has nothing waiting looks its line up in the cycle
  // it is accepted, so that it meets a load of the same cycle at the miss
  // port. Queued stores go first.
  logic [Threads-1:0] bypass_open;

  assign issue_any = |issue_open;
  assign bypass_open = ~queue_full & ~txop_pending_q & caught_up & ~hold & {Threads{!issue_any}};
  assign bypass = st_req_valid_i && st_req_i.op == OP_ST && bypass_open[st_req_i.thread];
  assign s0_valid = issue_any || bypass;
  assign s0_thread = issue_any ? pick : st_req_i.thread;
  assign s0_entry = issue_any ? issue_entry[pick] : push_entry;

  for (genvar t = 0; t < Threads; t++) begin : gen_issue
    assign issue[t] = s0_valid && s0_thread == thread_t'(t);
  end

  assign lookup_valid_o = s0_valid;
  assign lookup_req_o.addr = line_of(s0_entry.addr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b0;
      s1_valid_q <= 1'b0;
    end else begin
      if (issue_any) begin
        last_q <= pick;
      end
      s1_valid_q <= s0_valid && !kill[s0_thread];
    end
  end

  // The enable leaves out the bypass decision to keep its fanout off the
  // lookup valid. A request that does not enter the pipe loads flops that
  // s1_valid_q marks unused.
  always_ff @(posedge clk_i) begin
    if (issue_any || st_req_valid_i) begin
      s1_q.thread   <= s0_thread;
      s1_q.entry    <= s0_entry;
      s1_q.bypassed <= !issue_any;
    end
  end

  // ===========================================================================
  // S1: compare
  // ===========================================================================

  // A line locked in S1 may have its flops changed by the end of S1, which
  // the lookup of S0 does not show, so the store parks in S2 as well.
  line_addr_t s1_line;
  logic       s1_locked;
  logic       s1_copy_held;
  logic       s1_clear;
  logic       s1_stop;
  logic       s1_copy;

  assign s1_line = line_of(s1_q.entry.addr);
  assign s1_copy_held = copy_held(s1_line, s1_q.thread, s1_q.entry.tracked);

  always_comb begin
    s1_locked = 1'b0;
    for (int unsigned i = 0; i < LockSlots; i++) begin
      if ((mshr_lock_i[i].valid && mshr_lock_i[i].addr == s1_line
           && !(i == LockSlotCopy && s1_copy_held))
          || (snp_lock_i[i].valid && snp_lock_i[i].addr == s1_line)) begin
        s1_locked = 1'b1;
      end
    end
  end

  // Lookup results that make S2 park the store when no conflict comes first.
  // A store that needs a copy parks only while the copy request is busy.
  assign s1_clear = !lookup_rsp_i.tag_error && !lookup_rsp_i.state_error
                    && !(lookup_rsp_i.hit && lookup_rsp_i.state.error);
  assign s1_stop = s1_clear && (s1_locked || !lookup_rsp_i.hit || !lookup_rsp_i.state.excl);
  assign s1_copy = s1_clear && s1_q.entry.tracked && lookup_rsp_i.state.dirty
                   && !lookup_rsp_i.state.wr[s1_q.thread];

  // Load updates of this cycle are missing from the lookup answer. An R bit
  // counts unless a flash of its thread clears it at this edge.
  logic [Threads-1:0] s1_read;
  logic               s1_dropped;

  always_comb begin
    s1_read = '0;
    s1_dropped = 1'b0;
    for (int unsigned p = 0; p < 2; p++) begin
      if (ld_update_valid_i[p] && ld_update_i[p].addr == s1_line) begin
        if (ld_update_i[p].kind == UPD_SET_READ) begin
          s1_read = s1_read | (ld_update_i[p].rd & ~(flash_i.rollback | flash_i.commit));
        end else begin
          s1_dropped = 1'b1;
        end
      end
    end
  end

  // Conflicts that the lookup answer already shows
  thread_t s1_sibling;
  logic    s1_sibling_seen;
  logic    s1_own_seen;
  logic    s2_sibling_seen_q;
  logic    s2_own_seen_q;

  assign s1_sibling = !s1_q.thread;
  assign s1_sibling_seen = (lookup_rsp_i.hit && (lookup_rsp_i.state.rd[s1_sibling]
                                                 || lookup_rsp_i.state.wr[s1_sibling]))
                           || sig_hit_i[s1_sibling]
                           || (vb_lookup_rsp_i.hit && !vb_lookup_rsp_i.committed
                               && vb_lookup_rsp_i.owner == s1_sibling);
  assign s1_own_seen = !s1_q.entry.tracked
                       && ((lookup_rsp_i.hit && (lookup_rsp_i.state.rd[s1_q.thread]
                                                 || lookup_rsp_i.state.wr[s1_q.thread]))
                           || sig_hit_i[s1_q.thread]
                           || (vb_lookup_rsp_i.hit && !vb_lookup_rsp_i.committed
                               && vb_lookup_rsp_i.owner == s1_q.thread));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !kill[s1_q.thread];
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q.thread <= s1_q.thread;
      s2_q.entry <= s1_q.entry;
      s2_q.hit <= lookup_rsp_i.hit;
      s2_q.way <= lookup_rsp_i.way;
      s2_q.state <= lookup_rsp_i.state;
      s2_q.tag_error <= lookup_rsp_i.tag_error || lookup_rsp_i.state_error;
      s2_q.vb <= vb_lookup_rsp_i;
      s2_q.sig <= sig_hit_i;
      s2_q.locked <= s1_locked;
      s2_q.stop <= s1_stop;
      s2_q.copy <= s1_copy;
      s2_q.installed <= line_wake_valid_i && line_wake_addr_i == s1_line;
      s2_q.read <= s1_read;
      s2_q.dropped <= s1_dropped;
      s2_q.bypassed <= s1_q.bypassed;
      s2_sibling_seen_q <= s1_sibling_seen;
      s2_own_seen_q <= s1_own_seen;
    end
  end

  assign inflight_s1_o.valid = s1_valid_q;
  assign inflight_s1_o.addr = line_of(s1_q.entry.addr);
  assign inflight_s1_o.thread = s1_q.thread;
  assign inflight_s1_o.tracked = s1_q.entry.tracked;
  assign inflight_s1_o.store = 1'b1;

  // ===========================================================================
  // S2: conflicts, perform or park
  // ===========================================================================

  thread_t    thread;
  thread_t    sibling;
  line_addr_t line;
  set_t       set;
  logic       tracked;
  logic       live;
  logic       locked;
  logic       sibling_load;
  logic       own_load;
  logic       sibling_store;
  logic       own_store;
  logic       sibling_conflict;
  logic       self_conflict;
  logic       held;
  logic       yield;
  logic       copy_needed;
  logic       copy_pending;
  logic       s2_copy_held;
  logic       last_line;
  logic       copy_free;
  logic       last_valid_q;

  assign thread = s2_q.thread;
  assign sibling = !s2_q.thread;
  assign line = line_of(s2_q.entry.addr);
  assign set = set_t'(line[SetBits-1:0]);
  assign tracked = s2_q.entry.tracked;
  assign live = seq_live(thread_state_i[thread], s2_q.entry.seq);
  assign s2_copy_held = copy_held(line, thread, tracked);

  // Store of S2 against the line of S1, for the store that S2 performs at
  // this edge. A stage that does not move keeps its line, so an empty S1
  // counts as the same line and thread.
  logic s1_last_line;
  logic last_line_q;
  logic last_own_q;
  logic last_sibling_q;

  assign s1_last_line = !s1_valid_q || s1_line == line;

  always_ff @(posedge clk_i) begin
    last_line_q    <= s1_last_line;
    last_own_q     <= s1_last_line && s2_q.entry.tracked && (!s1_valid_q || s1_q.thread == thread);
    last_sibling_q <= s1_last_line && s2_q.entry.tracked && s1_valid_q && s1_q.thread != thread;
  end

  always_comb begin
    locked = 1'b0;
    for (int unsigned i = 0; i < LockSlots; i++) begin
      if ((mshr_lock_i[i].valid && mshr_lock_i[i].addr == line
           && !(i == LockSlotCopy && s2_copy_held))
          || (snp_lock_i[i].valid && snp_lock_i[i].addr == line)) begin
        locked = 1'b1;
      end
    end
  end

  // An invalidate of the line in a load pipe's register reaches the flops at
  // this edge, so the store gives way to it and runs again.
  always_comb begin
    yield = s2_q.dropped;
    for (int unsigned p = 0; p < 2; p++) begin
      if (ld_update_valid_i[p] && ld_update_i[p].kind == UPD_INVALIDATE
          && ld_update_i[p].addr == line) begin
        yield = 1'b1;
      end
      // A tracked load in T+1 sets R in the next cycle. The store gives way
      // and runs again, so that the load is ordered first and the store then
      // meets its R bit. The load's own R flag is not checked, to keep its
      // tag answer off this path. A load that already has R is a conflict
      // that this store sees in its lookup or in the load updates, and the
      // conflict comes first. A store that entered the pipe when it was
      // accepted is ordered ahead of a load accepted in the next cycle, so it
      // performs and the load sees it.
      if (load_t1_i[p].valid && load_t1_i[p].tracked && load_t1_i[p].addr == line
          && !(load_t1_i[p].thread == thread && s2_q.entry.tracked)
          && !(s2_q.bypassed && load_t1_i[p].fresh)) begin
        yield = 1'b1;
      end
    end
  end

  // Loads in T+2 whose R bit is written after our lookup
  always_comb begin
    sibling_load = 1'b0;
    own_load = 1'b0;
    for (int unsigned p = 0; p < 2; p++) begin
      if (load_t2_i[p].valid && load_t2_i[p].read_set && load_t2_i[p].addr == line) begin
        if (load_t2_i[p].thread == sibling) begin
          sibling_load = 1'b1;
        end else begin
          own_load = 1'b1;
        end
      end
    end
  end

  // Stores whose W bit was written after our lookup
  assign last_line = last_valid_q && last_line_q;
  assign own_store = last_valid_q && last_own_q;
  assign sibling_store = last_valid_q && last_sibling_q;

  assign sibling_conflict = s2_sibling_seen_q || s2_q.read[sibling] || sibling_store
                            || sibling_load;
  assign self_conflict = s2_own_seen_q || (!tracked && (s2_q.read[thread] || own_load
                                                        || own_store));
  assign held = sibling_conflict && thread_state_i[sibling].escalated
                && !thread_state_i[sibling].window_closed;

  // The store performed in the previous cycle wrote its line after our state
  // read. A line it made dirty needs a copy, and one it gave our W needs none.
  assign copy_needed = tracked && s2_q.hit && (s2_q.state.dirty || last_line)
                       && !(s2_q.state.wr[thread] || own_store);

  // A later store of the owner to a copy-pending line waits for the same
  // copy, whatever its lookup showed. The mark is taken from the request and
  // engine registers, so the store one cycle behind also sees it.
  assign copy_pending = tracked && (copy_requested(
      line, thread
  ) || (engine_valid_q && !engine_done_q && engine_q.addr == line && engine_thread_q == thread));

  // ---------------------------------------------------------------------------
  // S2 outcome
  // ---------------------------------------------------------------------------

  // The outcome is a priority chain: flushed or dropped, then a tag or state
  // error, a conflict, a lock, a yield, a miss or busy copy, an older pending
  // load and a full store buffer. It is written out as flat terms, so that
  // the inputs of this cycle meet candidates taken from flops at the last
  // gates. A store behind a pending load parks until the older loads woken
  // on the line have read it.
  logic error;
  logic conflict;
  logic stalled;
  logic parked;
  logic early_conflict;
  logic perform_early;
  logic miss_early;
  logic dead;
  logic late_conflict;
  logic blocked;
  logic perform;
  logic miss;
  logic conflict_abort;
  logic drop;
  logic rewind_early;
  logic park_early;

  // Flop terms
  assign error = s2_q.tag_error || (s2_q.hit && s2_q.state.error);
  assign early_conflict = s2_sibling_seen_q || s2_q.read[sibling] || sibling_store
                          || s2_own_seen_q || (!tracked && (s2_q.read[thread] || own_store));
  assign parked = !s2_q.hit || !s2_q.state.excl || (copy_needed && !copy_free);
  assign perform_early = s2_valid_q && !error && !early_conflict && !s2_q.locked && !parked;
  assign miss_early = s2_valid_q && !error && !early_conflict && !s2_q.locked
                      && (!s2_q.hit || !s2_q.state.excl);

  // Input terms
  assign dead = tracked && (flash_i.rollback[thread] || !live);
  assign late_conflict = sibling_load || (!tracked && own_load);
  assign blocked = dead || late_conflict || locked || yield;

  // Outcomes
  assign conflict = sibling_conflict || self_conflict;
  assign stalled = locked || s2_q.locked;
  assign perform = perform_early && !blocked && !pending_load_i && sdb_ready_i;
  assign miss = miss_early && !blocked;
  assign conflict_abort = s2_valid_q && conflict && !dead;
  assign drop = tracked && !flash_i.rollback[thread] && !live;
  assign rewind_early = error || (conflict ? !held
                                           : !stalled && (yield || (!parked && !pending_load_i
                                                                    && !sdb_ready_i)));
  assign park_early = !error && (conflict ? held
                                          : stalled || (!yield && (parked || pending_load_i)));

  for (genvar t = 0; t < Threads; t++) begin : gen_outcome
    logic mine;
    assign mine = s2_valid_q && thread == thread_t'(t);
    assign hold[t] = mine && (s2_q.stop || (s2_q.copy && !copy_free)) && !last_line;
    assign pop[t] = mine && (drop || perform);
    assign rewind[t] = mine && !dead && rewind_early;
    assign park[t] = mine && !dead && park_early;
    assign kill[t] = rewind[t] || park[t] || flush[t];
  end

  // Abort requests. An ECC abort from the store buffer takes the port in a
  // cycle that S2 leaves free. The request leaves flops in the next cycle, to
  // keep the S2 outcome off the input of stv_abt, and its fields are picked
  // after the flops, so that the late conflict terms load only the pick.
  typedef enum logic [1:0] {
    PICK_NONE,
    PICK_ECC,
    PICK_SIBLING,
    PICK_SELF
  } abort_pick_e;

  abort_pick_e               abort_pick;
  abort_pick_e               abort_pick_q;
  logic                      abort_open_q;
  thread_t                   abort_store_thread_q;
  thread_t                   abort_ecc_thread_q;
  seq_t        [Threads-1:0] abort_seq_q;
  logic        [Threads-1:0] abort_signature_q;
  line_addr_t                abort_line_q;
  line_addr_t                abort_ecc_line_q;
  thread_t                   abort_thread;

  always_comb begin
    if (conflict_abort) begin
      abort_pick = sibling_conflict ? PICK_SIBLING : PICK_SELF;
    end else if (ecc_abort_valid_i) begin
      abort_pick = PICK_ECC;
    end else begin
      abort_pick = PICK_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_pick_q <= PICK_NONE;
      abort_open_q <= 1'b0;
      abort_store_thread_q <= '0;
      abort_ecc_thread_q <= '0;
      abort_seq_q <= '0;
      abort_signature_q <= '0;
      abort_line_q <= '0;
      abort_ecc_line_q <= '0;
    end else begin
      abort_pick_q <= abort_pick;
      abort_open_q <= 1'b1;
      abort_store_thread_q <= thread;
      abort_ecc_thread_q <= ecc_abort_thread_i;
      for (int unsigned t = 0; t < Threads; t++) begin
        abort_seq_q[t] <= thread_state_i[t].seq;
        abort_signature_q[t] <= s2_q.sig[t] && !(s2_q.hit && (s2_q.state.rd[t] || s2_q.state.wr[t]));
      end
      abort_line_q <= line;
      abort_ecc_line_q <= ecc_abort_line_i;
    end
  end

  always_comb begin
    unique case (abort_pick_q)
      PICK_ECC:     abort_thread = abort_ecc_thread_q;
      PICK_SIBLING: abort_thread = !abort_store_thread_q;
      default:      abort_thread = abort_store_thread_q;
    endcase
  end

  assign abort_valid_o = abort_pick_q != PICK_NONE;

  always_comb begin
    abort_o = '0;
    abort_o.addr_valid = abort_open_q;
    abort_o.addr = abort_pick_q == PICK_ECC ? abort_ecc_line_q : abort_line_q;
    if (abort_valid_o) begin
      abort_o.thread = abort_thread;
      abort_o.seq = abort_seq_q[abort_thread];
    end
    unique case (abort_pick_q)
      PICK_ECC: abort_o.cause = CAUSE_ECC;
      PICK_SIBLING: begin
        abort_o.cause = CAUSE_CONFLICT_SIB;
        abort_o.signature = abort_signature_q[abort_thread];
      end
      PICK_SELF: begin
        abort_o.cause = CAUSE_CONFLICT_SELF;
        abort_o.signature = abort_signature_q[abort_thread];
      end
      default:  ;
    endcase
  end

  assign ecc_abort_taken_o = ecc_abort_valid_i && !(s2_valid_q && conflict && !dead);

  // Miss or upgrade
  assign miss_valid_o = miss_early && !blocked;
  always_comb begin
    miss_o = '0;
    miss_o.port = PORT_ST;
    miss_o.thread = thread;
    miss_o.addr = s2_q.entry.addr;
    miss_o.size = SIZE_8;
    miss_o.store = 1'b1;
    miss_o.upgrade = s2_q.hit;
    miss_o.victim_buffer = !s2_q.hit && s2_q.vb.hit && !s2_q.vb.committed
                           && s2_q.vb.owner == thread;
    miss_o.tracked = s2_q.entry.tracked;
    miss_o.seq = s2_q.entry.seq;
  end

  // Copy requests wait in order in two registers until the engine takes
  // them. Their stores are already performed as waiting entries of the store
  // data buffer.
  logic                    copy_start;
  logic                    copy_snooped;
  logic [CopyRequests-1:0] copy_aborted;
  logic                    copy_taken;

  assign copy_start = perform && copy_needed;
  assign copy_free  = !copy_valid_q[CopyRequests-1];

  // A snoop that locks the line of the oldest request holds it back. The line
  // has W, so the snoop either aborts the owner, which drops the request, or
  // is answered RETRY and changes nothing.
  always_comb begin
    copy_snooped = 1'b0;
    for (int unsigned i = 0; i < LockSlots; i++) begin
      if (snp_lock_i[i].valid && snp_lock_i[i].addr == copy_q[0].addr) begin
        copy_snooped = 1'b1;
      end
    end
  end

  // A rollback of the store's thread drops the request with its waiting
  // entries. The rollback comes with every state-word error mark, and the copy
  // would otherwise send the marked line's data unpoisoned ahead of its flush.
  for (genvar r = 0; r < CopyRequests; r++) begin : gen_copy_abort
    assign copy_aborted[r] = copy_valid_q[r] && flash_i.rollback[copy_thread_q[r]];
  end

  assign copy_drop = |copy_aborted;
  assign copy_valid_o = copy_valid_q[0] && !copy_snooped && !copy_aborted[0];
  assign copy_o = copy_q[0];
  assign copy_taken = copy_valid_o && copy_ready_i;

  always_comb begin
    queue_wake = store_wake_i;
    queue_wake[WakeMshr] = store_wake_i[WakeMshr] || copy_drop;
  end

  // The requests that stay move to the front, and a new one joins behind them
  logic      [CopyRequests-1:0] copy_stay;
  logic      [CopyRequests-1:0] copy_valid_d;
  copy_req_t [CopyRequests-1:0] copy_d;
  thread_t   [CopyRequests-1:0] copy_thread_d;

  assign copy_stay = copy_valid_q & ~copy_aborted & ~(CopyRequests'(copy_taken));

  always_comb begin
    int unsigned fill;
    copy_valid_d  = '0;
    copy_d        = copy_q;
    copy_thread_d = copy_thread_q;
    fill          = 0;
    for (int unsigned r = 0; r < CopyRequests; r++) begin
      if (copy_stay[r]) begin
        copy_valid_d[fill]  = 1'b1;
        copy_d[fill]        = copy_q[r];
        copy_thread_d[fill] = copy_thread_q[r];
        fill++;
      end
    end
    if (copy_start && fill < CopyRequests) begin
      copy_valid_d[fill]  = 1'b1;
      copy_d[fill].set    = set;
      copy_d[fill].way    = s2_q.way;
      copy_d[fill].addr   = line;
      copy_thread_d[fill] = thread;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= '0;
    end else begin
      copy_valid_q <= copy_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    copy_q        <= copy_d;
    copy_thread_q <= copy_thread_d;
  end

  // Copy under way
  //
  // The engine's copy stays copy-pending until the engine has read the line
  // and taken its writeback entry, and then releases the waiting entries. The
  // owner's stores pass the engine's interlock meanwhile, because the engine
  // never changes the line state of a copy with waiting stores.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_valid_q <= 1'b0;
      engine_done_q  <= 1'b0;
    end else if (copy_taken) begin
      engine_valid_q <= 1'b1;
      engine_done_q  <= 1'b0;
    end else if (engine_valid_q) begin
      if (flash_i.rollback[engine_thread_q] || (engine_done_q && !engine_locked)) begin
        engine_valid_q <= 1'b0;
      end
      if (copy_done_i) begin
        engine_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_taken) begin
      engine_q <= copy_q[0];
      engine_thread_q <= copy_thread_q[0];
    end
  end

  assign engine_locked = mshr_lock_i[LockSlotCopy].valid
                         && mshr_lock_i[LockSlotCopy].addr == engine_q.addr;
  assign copy_live_o = engine_valid_q && !engine_done_q;

  assign sdb_release_o.valid = engine_valid_q && !engine_done_q && copy_done_i;
  assign sdb_release_o.set = engine_q.set;
  assign sdb_release_o.way = engine_q.way;

  for (genvar r = 0; r < CopyRequests; r++) begin : gen_copy_keep
    assign copy_keep_o[r].valid = copy_valid_q[r];
    assign copy_keep_o[r].set   = copy_q[r].set;
    assign copy_keep_o[r].way   = copy_q[r].way;
  end

  assign copy_keep_o[CopyRequests].valid = copy_live_o;
  assign copy_keep_o[CopyRequests].set   = engine_q.set;
  assign copy_keep_o[CopyRequests].way   = engine_q.way;

  always_comb begin
    copy_owner_o                  = '0;
    copy_owner_o[engine_thread_q] = copy_live_o;
  end

  // Park causes and the wakes that end them
  logic copy_wait;
  logic line_installed;

  // A store parked on an interlock or on the sibling's escalation hold is
  // judged again in every cycle from the current locks and token state, so a
  // cause that ends in its own S1 or S2 cycle cannot strand it.
  for (genvar t = 0; t < Threads; t++) begin : gen_level
    line_addr_t head_line;
    logic       head_locked;
    logic       sibling_held;

    assign head_line = queue_view_o[t][0].addr[WordAddrBits-1:OffsetBits-3];
    assign sibling_held = thread_state_i[!t].escalated && !thread_state_i[!t].window_closed;

    always_comb begin
      head_locked = 1'b0;
      for (int unsigned i = 0; i < LockSlots; i++) begin
        if ((mshr_lock_i[i].valid && mshr_lock_i[i].addr == head_line)
            || (snp_lock_i[i].valid && snp_lock_i[i].addr == head_line)) begin
          head_locked = 1'b1;
        end
      end
    end

    assign level_clear[t] = !head_locked && !sibling_held;
  end

  assign copy_wait = !sibling_conflict && !self_conflict && !locked && !s2_q.locked
                     && copy_needed && s2_q.state.excl && !copy_free;
  assign line_installed = s2_q.installed || (line_wake_valid_i && line_wake_addr_i == line);

  // A store parked for a clean copy is run again only by an MSHR wake, which
  // ends its copy or the copy ahead of it, and ignores a wake of its park
  // cycle, which cannot be that copy's. A store whose miss was taken waits
  // for the MSHR wake that names its line, which follows an install and a
  // lost UPGRADE alike. If the line was installed after the lookup, or its
  // wake comes in the park cycle, the store is run again at once, because
  // nothing else would wake it. A refused miss waits for an MSHR to come
  // free. The MSHR answers in the cycle after the park, so the queue learns
  // of the refusal then, and the MSHR's retry comes one cycle later at the
  // earliest.
  always_comb begin
    park_wake  = '1;
    park_woken = store_wake_i != '0;
    park_line  = 1'b0;
    park_level = 1'b0;
    if (held || locked || s2_q.locked) begin
      park_wake  = '0;
      park_woken = 1'b0;
      park_level = 1'b1;
    end else if (copy_wait) begin
      park_wake = '0;
      park_wake[WakeMshr] = 1'b1;
      park_woken = (store_wake_i[WakeMshr] || copy_drop) && !copy_start;
    end else if (miss) begin
      park_wake  = '0;
      park_line  = 1'b1;
      park_woken = line_installed || (mshr_line_valid_i && mshr_line_addr_i == line);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_sent_q <= 1'b0;
      refused_thread_q <= '0;
    end else begin
      miss_sent_q <= miss;
      refused_thread_q <= thread;
    end
  end

  assign refused = miss_sent_q && !miss_accept_i;

  // Perform. The valid ports repeat the perform terms instead of reading one
  // net, to keep the internal loads off the port drivers.
  assign sdb_push_valid_o = perform_early && !blocked && !pending_load_i && sdb_ready_i;
  assign sdb_push_o.line = line;
  assign sdb_push_o.set = set;
  assign sdb_push_o.way = s2_q.way;
  assign sdb_push_o.word = s2_q.entry.addr[5:3];
  assign sdb_push_o.data = s2_q.entry.data;
  assign sdb_push_o.mask = s2_q.entry.mask;
  assign sdb_push_o.thread = thread;
  assign sdb_push_o.tracked = s2_q.entry.tracked;
  assign sdb_push_o.waiting = copy_needed || copy_pending;

  always_comb begin
    update_valid_o = perform_early && !blocked && !pending_load_i && sdb_ready_i;
    update_o = '0;
    update_o.kind = UPD_SET_WRITE;
    update_o.set = set;
    update_o.way = s2_q.way;
    update_o.thread = thread;
    update_o.addr = line;
    update_o.wr = s2_q.entry.tracked ? Threads'(1) << thread : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= perform;
    end
  end

  assign pending_thread_o = s1_q.thread;
  assign pending_line_o = s1_line;

  assign store_probe_o.valid = s2_valid_q;
  assign store_probe_o.perform = perform_early && !blocked && !pending_load_i && sdb_ready_i;
  assign store_probe_o.addr = line;
  assign store_probe_o.thread = thread;
  assign store_probe_o.tracked = s2_q.entry.tracked;

  assign inflight_s2_o.valid = s2_valid_q;
  assign inflight_s2_o.addr = line;
  assign inflight_s2_o.thread = thread;
  assign inflight_s2_o.tracked = s2_q.entry.tracked;
  assign inflight_s2_o.store = 1'b1;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> st_req_ready_o == '0);

  a_txop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      txop_valid_o && !txop_ready_i |=> txop_valid_o && $stable(
      txop_o
  ));

  a_copy_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_valid_o && !copy_ready_i |=> copy_valid_q[0] && $stable(
      copy_o
  ));

  a_copy_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_start |-> !copy_valid_q[CopyRequests-1] || copy_taken || copy_drop);

  a_txop_after_stores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      txop_valid_o |-> queue_empty_o[txop_o.thread]);

  // Stores leave the queue in program order: S2 only ever pops the head
  a_pop_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && (pop[thread] || rewind[thread] || park[thread])
      |-> queue_view_o[thread][0].valid
          && queue_view_o[thread][0].addr == word_of(
      s2_q.entry.addr
  ));

  // The engine ends every copy it keeps with its release, unless the owner
  // rolls back first and drops the waiting entries
  a_copy_done_before_unlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      engine_valid_q && !engine_done_q && !copy_done_i && !engine_locked
      && !flash_i.rollback[engine_thread_q] |=> !engine_valid_q || engine_locked || engine_done_q);

  a_one_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_valid_o |-> sdb_push_valid_o);

  // A thread is held back only while its store in S2 does not perform
  a_hold_no_perform :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold != '0 |-> !sdb_push_valid_o);

  // Loads take queued stores of their own thread, so a queue that holds
  // stores must share the tracking of the thread's loads
  for (genvar t = 0; t < Threads; t++) begin : gen_queue_tracking
    a_queue_tracking :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !queue_empty_o[t] |-> queue_tracked_q[t] == (thread_state_i[t].active
                                                       && !thread_state_i[t].suspended));
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
