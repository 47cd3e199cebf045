// =============================================================================
// stv_req_load_pipe.sv : One load pipe, accept to response
// =============================================================================

module stv_req_load_pipe
  import stv_pkg::*;
  import stv_req_pkg::*;
#(
    parameter stv_cfg_t    Cfg        = StvDefaultCfg,
    parameter int unsigned Port       = 0,
    parameter type         load_req_t = stv_pkg::load_req_t,
    parameter type         load_rsp_t = stv_pkg::load_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Core load port
    input  logic      ld_req_valid_i,
    output logic      ld_req_ready_o,
    input  load_req_t ld_req_i,
    output logic      ld_rsp_valid_o,
    output load_rsp_t ld_rsp_o,

    // Wakes of filled misses
    input  logic       wake_valid_i,
    input  load_wake_t wake_i,
    output logic       wake_ready_o,

    input thread_state_t [Threads-1:0] thread_state_i,
    input logic          [Threads-1:0] thread_end_i,
    input flash_t                      flash_i,

    // Lookup, update and abort
    output logic           lookup_valid_o,
    output lookup_req_t    lookup_req_o,
    input  lookup_rsp_t    lookup_rsp_i,
    input  vb_lookup_rsp_t vb_lookup_rsp_i,
    output logic           update_valid_o,
    output line_update_t   update_o,
    output logic           abort_valid_o,
    output abort_req_t     abort_o,
    // Only an invalidate of the other pipe matters here
    // verilator lint_off UNUSEDSIGNAL
    input  logic           peer_update_valid_i,
    input  line_update_t   peer_update_i,
    // verilator lint_on UNUSEDSIGNAL

    // Miss, answered in the next cycle
    output logic       miss_valid_o,
    output miss_req_t  miss_o,
    input  logic       miss_accept_i,
    // Load misses taken and woken loads that have read their word, a miss
    // that waits for its answer, and a refused one
    output logic       miss_counted_o,
    output logic       wake_done_o,
    output logic       miss_wait_o,
    output logic       miss_refused_o,
    output thread_t    miss_thread_o,
    output load_id_t   miss_id_o,
    output line_addr_t miss_line_o,

    // Interlocks and cross-pipe state
    input  line_lock_t   [LockSlots-1:0]                          mshr_lock_i,
    input  line_lock_t   [LockSlots-1:0]                          snp_lock_i,
    input  queue_view_t  [  Threads-1:0][Cfg.StoreQueueDepth-1:0] queue_view_i,
    input  store_probe_t                                          store_probe_i,
    // Only the line of the other pipe's T+1 load matters here
    // verilator lint_off UNUSEDSIGNAL
    input  load_probe_t                                           peer_probe_i,
    // verilator lint_on UNUSEDSIGNAL
    output load_probe_t                                           probe_t1_o,
    output load_probe_t                                           probe_t2_o,
    output inflight_t                                             inflight_t1_o,
    output inflight_t                                             inflight_t2_o,

    // Bank claim of port 0, seen by port 1 and unused on port 0. The claim
    // holds when its valid and hit are high, its line is not locked and its
    // bank is not stolen. The hit is port 0's tag answer itself.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                      peer_claim_valid_i,
    input  logic                      peer_claim_hit_i,
    input  logic                      peer_claim_locked_i,
    input  logic       [BankBits-1:0] peer_claim_bank_i,
    input  word_addr_t                peer_claim_addr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [   Banks-1:0] bank_steal_i,
    output logic                      early_bank_valid_o,
    output logic       [BankBits-1:0] early_bank_o,
    output logic                      claim_valid_o,
    output logic                      claim_locked_o,
    output logic       [BankBits-1:0] claim_bank_o,
    output word_addr_t                claim_addr_o,

    // Store data buffer forwarding
    output sdb_query_t sdb_query_o,
    input  forward_t   sdb_forward_i,
    output sdb_query_t sdb_early_query_o,
    input  forward_t   sdb_early_forward_i,

    // Data bank
    output logic                       bank_valid_o,
    output logic                       bank_drop_o,
    output logic   [     BankBits-1:0] bank_o,
    output logic   [row_bits(Cfg)-1:0] row_o,
    output logic                       dirty_o,
    output paddr_t                     addr_o,
    input  code_t                      code_i,
    input  logic                       syndrome_nz_i,
    input  word_t                      fix_data_i,
    input  logic                       fix_uncorrectable_i,
    input  logic                       fix_poison_i,
    // The line of the T+3 word was made dirty after the lookup
    output logic                       dirty_late_o,

    // Correction of a held response, and that of port 0 seen by port 1
    output logic                       fix_pending_o,
    output line_addr_t                 fix_line_o,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                       peer_fix_pending_i,
    input  line_addr_t                 peer_fix_line_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned SetBits = set_bits(Cfg);
  localparam int unsigned WayBits = way_bits(Cfg);
  localparam int unsigned RowBits = row_bits(Cfg);
  localparam int unsigned QueueDepth = Cfg.StoreQueueDepth;

  typedef logic [RowBits-1:0] row_t;

  typedef enum logic [2:0] {
    KIND_DATA,
    KIND_MISS,
    KIND_REPLAY,
    KIND_ABORTED,
    KIND_ERROR
  } kind_e;

  // T+1 stage
  typedef struct packed {
    thread_t      thread;
    load_id_t     id;
    paddr_t       addr;
    access_size_e size;
    logic         tracked;
    seq_t         seq;
    logic         error;
    logic         wake;
    logic         queue_replay;
    logic         queue_forward;
    word_t        queue_data;
    logic         dead;
    logic         live;
  } stage1_t;

  // T+2 stage, also kept with a response that waits for its corrected word
  typedef struct packed {
    kind_e        kind;
    thread_t      thread;
    load_id_t     id;
    paddr_t       addr;
    access_size_e size;
    logic         tracked;
    seq_t         seq;
    set_t         set;
    way_t         way;
    logic         dirty;
    logic [1:0]   wr;
    logic         victim_buffer;
    logic         read_set;
    logic         wake;
    logic         queue_forward;
    word_t        queue_data;
  } stage2_t;

  // ===========================================================================
  // Pipe control
  // ===========================================================================

  logic         hold_q;
  logic         wake_q_valid;
  load_wake_t   wake_q;
  logic         s1_valid_q;
  stage1_t      s1_q;
  logic         s2_valid_q;
  stage2_t      s2_q;
  logic         s2_held_q;
  logic         late_q;
  logic         s2_late_q;
  forward_t     late_forward_q;
  logic         s2_stored_q;
  logic         s2_tx_stored_q;
  thread_t      s2_tx_writer_q;
  code_t        held_code_q;
  logic         held_nz_q;
  forward_t     held_forward_q;
  forward_t     forward;
  logic         rsp_valid_q;
  logic         rsp_pending_q;
  logic         hold_port_q;
  logic         s1_valid_port_q;
  logic         s2_miss_q;
  logic         query_valid_q;
  sdb_query_t   query_q;
  byte_mask_t   s2_bytes;
  // The response keeps the whole T+2 record for the error policy
  // verilator lint_off UNUSEDSIGNAL
  stage2_t      rsp_ctx_q;
  // verilator lint_on UNUSEDSIGNAL
  logic         rsp_late_dirty_q;
  logic         rsp_tx_stored_q;
  thread_t      rsp_tx_writer_q;
  byte_mask_t   rsp_forward_mask_q;
  word_t        rsp_forward_data_q;
  load_status_e rsp_status_q;
  word_t        rsp_data_q;

  logic         fix_update_valid;
  line_update_t fix_update;
  logic         fix_abort_valid;
  abort_req_t   fix_abort;
  load_status_e fix_status;
  word_t        fix_data;
  thread_t      fix_owner;
  logic         fix_collision;
  logic         fix_dirty;

  logic         advance;
  logic         accept;
  logic         take_wake;
  logic         hold_d;

  logic         wake_q_valid_d;
  logic         ready_q;
  logic         wake_ready_q;

  // A hold cycle stops every stage so that the corrected word can use the
  // response slot. Ready is low in it.
  assign advance = !hold_q;
  assign take_wake = advance && wake_q_valid;
  assign accept = take_wake || (ld_req_valid_i && ld_req_ready_o);

  always_comb begin
    wake_q_valid_d = wake_q_valid;
    if (wake_valid_i && wake_ready_o) begin
      wake_q_valid_d = 1'b1;
    end else if (take_wake) begin
      wake_q_valid_d = 1'b0;
    end
  end

  // Both readies are registered from the state of the next cycle, because
  // the hold and wake flops drive the whole pipe and are slow to a port.
  // stv_req holds the load ready low in reset, since a path from rst_ni to a
  // port has no time in the unit budget. The wake valid of stv_mshr is low
  // in reset, so the wake ready needs no such gate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q_valid <= 1'b0;
      ready_q      <= 1'b1;
      wake_ready_q <= 1'b1;
    end else begin
      wake_q_valid <= wake_q_valid_d;
      ready_q      <= !hold_d && !wake_q_valid_d;
      wake_ready_q <= !hold_d || !wake_q_valid_d;
    end
  end

  assign ld_req_ready_o = ready_q;
  assign wake_ready_o   = wake_ready_q;

  always_ff @(posedge clk_i) begin
    if (wake_valid_i && wake_ready_o) begin
      wake_q <= wake_i;
    end
  end

  // ===========================================================================
  // T: accept, tag lookup and parked store check
  // ===========================================================================

  load_req_t                                         core_req;
  stage1_t                                           s1_d;
  thread_t                                           check_thread;
  paddr_t                                            check_addr;
  byte_mask_t                                        check_bytes;
  queue_view_t [QueueDepth-1:0]                      view;
  logic        [QueueDepth-1:0]                      queue_overlap;
  logic                                              queue_covers;
  word_t                                             queue_data;

  // A missed load remembers whether it was tracked, because an abort clears
  // the tracked flag of its MSHR target and the woken load must still answer
  // ABORTED.
  logic        [   Threads-1:0][(1<<LoadIdBits)-1:0] miss_tracked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_tracked_q <= '0;
    end else if (miss_counted_o) begin
      miss_tracked_q[rsp_ctx_q.thread][rsp_ctx_q.id] <= rsp_ctx_q.tracked;
    end
  end

  // Liveness of a missed tracked load, cleared by the end flag of its thread.
  // The 8-bit sequence number cannot stand for it, because a wait for the fill
  // is unbounded and the number matches again after 256 transactions.
  logic [Threads-1:0][(1<<LoadIdBits)-1:0] miss_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_live_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (thread_end_i[t]) begin
          miss_live_q[t] <= '0;
        end
      end
      if (miss_counted_o) begin
        miss_live_q[rsp_ctx_q.thread][rsp_ctx_q.id] <= rsp_ctx_q.tracked
            && rsp_status_q != LD_ABORTED && !thread_end_i[rsp_ctx_q.thread];
      end
    end
  end

  assign core_req = ld_req_i;
  assign check_thread = take_wake ? wake_q.thread : core_req.thread;
  assign check_addr = take_wake ? wake_q.addr : core_req.addr;
  assign check_bytes = take_wake ? load_bytes(
      wake_q.addr, wake_q.size
  ) : load_bytes(
      core_req.addr, core_req.size
  );
  assign view = queue_view_i[check_thread];

  // Youngest queued store of the thread that shares a byte with the load
  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      queue_overlap[i] = view[i].valid && view[i].addr == word_of(check_addr) &&
          |(view[i].mask & check_bytes);
    end
    queue_covers = 1'b0;
    queue_data   = '0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (queue_overlap[i]) begin
        queue_covers = (check_bytes & ~view[i].mask) == '0;
        queue_data   = view[i].data;
      end
    end
  end

  // A load takes its bytes from the youngest overlapping store of its thread
  // that is not yet performed when that store covers it, and replays when it
  // covers only part. A woken load always replays on an overlap, because the
  // queue can hold stores accepted after the load.
  always_comb begin
    s1_d = '0;
    if (take_wake) begin
      s1_d.thread  = wake_q.thread;
      s1_d.id      = wake_q.id;
      s1_d.addr    = wake_q.addr;
      s1_d.size    = wake_q.size;
      s1_d.tracked = wake_q.tracked || miss_tracked_q[wake_q.thread][wake_q.id];
      s1_d.seq     = wake_q.seq;
      s1_d.error   = wake_q.error;
      s1_d.wake    = 1'b1;
      s1_d.live    = miss_live_q[wake_q.thread][wake_q.id];
    end else begin
      s1_d.thread = core_req.thread;
      s1_d.id = core_req.id;
      s1_d.addr = core_req.addr;
      s1_d.size = core_req.size;
      s1_d.tracked = thread_state_i[core_req.thread].active
                     && !thread_state_i[core_req.thread].suspended;
      s1_d.seq = thread_state_i[core_req.thread].seq;
      s1_d.dead = s1_d.tracked && thread_state_i[core_req.thread].doomed;
      s1_d.live = seq_live(thread_state_i[core_req.thread], thread_state_i[core_req.thread].seq);
    end
    s1_d.queue_forward = !take_wake && queue_overlap != '0 && queue_covers;
    s1_d.queue_replay = queue_overlap != '0 && !s1_d.queue_forward;
    s1_d.queue_data = queue_data;
  end

  // A held T+1 load looks its line up again, so that its compare sees the
  // state of the cycle in which it really advances.
  assign lookup_valid_o = advance ? accept : s1_valid_q;
  assign lookup_req_o.addr = advance ? line_of(s1_d.addr) : line_of(s1_q.addr);

  // Interlocks of the line looked up, for the bank read of the next cycle
  logic lookup_locked;
  logic locked_q;

  always_comb begin
    lookup_locked = 1'b0;
    for (int unsigned i = 0; i < LockSlots; i++) begin
      if ((mshr_lock_i[i].valid && mshr_lock_i[i].addr == lookup_req_o.addr)
          || (snp_lock_i[i].valid && snp_lock_i[i].addr == lookup_req_o.addr)) begin
        lookup_locked = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      locked_q   <= 1'b0;
    end else begin
      if (advance) begin
        s1_valid_q <= accept;
      end
      locked_q <= lookup_locked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && accept) begin
      s1_q <= s1_d;
    end
  end

  // Liveness of the T+1 load in its current cycle
  logic s1_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_live_q <= 1'b0;
    end else if (advance && accept) begin
      s1_live_q <= s1_d.live && !thread_end_i[s1_d.thread];
    end else begin
      s1_live_q <= s1_live_q && !thread_end_i[s1_q.thread];
    end
  end

  // ===========================================================================
  // T+1: compare, conflicts, R bit and bank address
  // ===========================================================================

  line_addr_t                s1_line;
  set_t                      s1_set;
  thread_t                   sibling;
  logic                      s1_live;
  logic                      s1_doomed;
  logic                      hit;
  logic                      locked;
  logic                      sibling_write;
  logic                      own_store_write;
  logic                      line_error;
  logic                      bank_conflict;
  logic                      bank_stolen;
  logic                      store_overlap;
  logic                      needs_read;
  logic                      set_read;
  logic                      conflict;
  logic                      own_victim;
  logic                      bank_free;
  logic                      bank_early;
  logic                      bank_ready;
  logic                      bank_read;
  logic                      line_dropped;
  logic                      s1_stored;
  logic                      s1_replay;
  kind_e                     s1_kind;
  stage2_t                   s2_d;
  logic       [BankBits-1:0] s1_bank;
  row_t                      s1_row;

  assign s1_line = line_of(s1_q.addr);
  assign s1_set = set_t'(s1_line[SetBits-1:0]);
  assign sibling = !s1_q.thread;
  // Liveness is taken at acceptance and ends with the end flag of stv_abt,
  // which is high in the cycle before an abort or close takes effect. A new
  // transaction starts only after the thread has been inactive, so a load
  // that was live never becomes live again. Thread state stays off the T+1
  // outputs this way.
  assign s1_live = s1_live_q;
  assign s1_doomed = s1_q.tracked && !s1_live;
  assign hit = lookup_rsp_i.hit;
  assign s1_bank = {s1_set[0], s1_q.addr[5:3]};
  assign s1_row = row_t'(((32'(s1_set) >> 1) << WayBits) | 32'(lookup_rsp_i.way));

  always_comb begin
    locked = 1'b0;
    for (int unsigned i = 0; i < LockSlots; i++) begin
      if ((mshr_lock_i[i].valid && mshr_lock_i[i].addr == s1_line)
          || (snp_lock_i[i].valid && snp_lock_i[i].addr == s1_line)) begin
        locked = 1'b1;
      end
    end
  end

  // The store in S2 writes its flops at the end of this cycle, after our
  // lookup, so it counts as if its W bit were already set. A load held in T+1
  // runs a cycle late, and a store performed then was accepted no earlier
  // than the load, so it is ordered after it and is left out.
  assign sibling_write = (hit && lookup_rsp_i.state.wr[sibling])
                         || (vb_lookup_rsp_i.hit && !vb_lookup_rsp_i.committed
                             && vb_lookup_rsp_i.owner == sibling)
                         || (store_probe_i.valid && store_probe_i.perform && !late_q
                             && store_probe_i.tracked && store_probe_i.thread == sibling
                             && store_probe_i.addr == s1_line);
  assign own_store_write = store_probe_i.valid && store_probe_i.perform
                           && store_probe_i.tracked && store_probe_i.thread == s1_q.thread
                           && store_probe_i.addr == s1_line;
  assign line_error = lookup_rsp_i.tag_error || lookup_rsp_i.state_error
                      || (hit && lookup_rsp_i.state.error);
  assign own_victim = vb_lookup_rsp_i.hit && !vb_lookup_rsp_i.committed
                      && vb_lookup_rsp_i.owner == s1_q.thread;
  assign needs_read = !(hit && lookup_rsp_i.state.rd[s1_q.thread]);

  if (Port == 0) begin : gen_no_bank_conflict
    assign bank_conflict = 1'b0;
  end else begin : gen_bank_conflict
    // The tag answer and lock check of port 0 join last. Both ports see one
    // steal vector, so the claimed bank is checked here against it.
    assign bank_conflict = peer_claim_hit_i && !peer_claim_locked_i && peer_claim_valid_i
                           && !bank_steal_i[s1_bank] && peer_claim_bank_i == s1_bank
                           && peer_claim_addr_i != word_of(
        s1_q.addr
    );
  end

  // A hit whose bank is taken for a starved line read replays
  assign bank_stolen = hit && bank_steal_i[s1_bank];

  // A reader doomed after it was accepted still charges the conflict to the
  // holder, because the load was ordered while its transaction was live. A
  // woken load is judged by the state it finds now.
  assign conflict = sibling_write && !s1_q.error && !s1_q.dead && !(s1_q.wake && s1_doomed);

  // Overlaps with performed stores are checked here, before R is set. The
  // buffer answers every query and the answer is used only on a hit, so the
  // hit is kept off the query.
  assign sdb_early_query_o.valid = s1_valid_q;
  assign sdb_early_query_o.set = s1_set;
  assign sdb_early_query_o.way = lookup_rsp_i.way;
  assign sdb_early_query_o.word = s1_q.addr[5:3];
  assign sdb_early_query_o.thread = s1_q.thread;
  assign sdb_early_query_o.bytes = load_bytes(s1_q.addr, s1_q.size);
  // A load served from the queue ignores older entries of the buffer, but a
  // poisoned entry still replays it.
  assign store_overlap = s1_q.queue_replay
                         || (hit && (((sdb_early_forward_i.multiple || sdb_early_forward_i.own_partial)
                                      && !s1_q.queue_forward)
                                     || (sdb_early_forward_i.hit && sdb_early_forward_i.poison)));

  // An invalidate of this cycle is not in the lookup answer yet
  assign line_dropped = (update_valid_o && update_o.kind == UPD_INVALIDATE
                         && update_o.addr == s1_line)
                        || (peer_update_valid_i && peer_update_i.kind == UPD_INVALIDATE
                            && peer_update_i.addr == s1_line);

  // A store performed now writes the line after this lookup
  assign s1_stored = store_probe_i.valid && store_probe_i.perform && store_probe_i.addr == s1_line;

  assign s1_replay = line_error || locked || locked_q || conflict || bank_conflict || bank_stolen
                     || store_overlap || line_dropped;

  always_comb begin
    if (s1_q.error) begin
      s1_kind = KIND_ERROR;
    end else if (s1_doomed) begin
      s1_kind = KIND_ABORTED;
    end else if (s1_replay) begin
      s1_kind = KIND_REPLAY;
    end else if (!hit) begin
      // A queued store is forwarded only on a hit
      s1_kind = s1_q.queue_forward ? KIND_REPLAY : KIND_MISS;
    end else begin
      s1_kind = KIND_DATA;
    end
  end

  assign set_read = s1_valid_q && advance && !s1_q.error && !s1_doomed && !s1_replay && hit
                    && s1_q.tracked && needs_read && !own_store_write;
  // An interlocked line is not read, so that a load loop on it cannot keep
  // its bank from the drain or line read that the lock waits for. The lock
  // is taken from the lookup cycle to keep the lock compare off the bank
  // port, and a load whose line is locked in either cycle replays.
  // The hits of both ports come from the tag answer late in T+1, so every
  // other term is gathered first
  assign bank_free = s1_valid_q && advance && !s1_q.error && !s1_doomed;
  assign bank_early = bank_free && !bank_steal_i[s1_bank];
  assign bank_ready = bank_early && !locked_q;
  assign bank_read = bank_ready && hit && !bank_conflict;

  // A line locked only from T+1 is still read, because the same-cycle lock
  // is kept off the bank port. The data unit then drops the error event and
  // the write-back of that read, since the load replays.
  logic bank_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_drop_q <= 1'b0;
    end else begin
      bank_drop_q <= bank_read && locked;
    end
  end

  // R bit of a tracked hit, and the abort of a sibling that holds the line.
  // In a hold cycle the ports carry the error policy of the held response.
  logic         update_valid_d;
  line_update_t update_d;
  logic         abort_valid_d;
  abort_req_t   abort_d;
  logic         read_flashed;

  always_comb begin
    update_valid_d = 1'b0;
    update_d = '0;
    abort_valid_d = 1'b0;
    abort_d = '0;
    if (set_read) begin
      update_valid_d = 1'b1;
      update_d.kind = UPD_SET_READ;
      update_d.set = s1_set;
      update_d.way = lookup_rsp_i.way;
      update_d.thread = s1_q.thread;
      update_d.addr = s1_line;
      update_d.rd = Threads'(1) << s1_q.thread;
    end
    if (s1_valid_q && advance && conflict) begin
      abort_valid_d = 1'b1;
      abort_d.thread = sibling;
      abort_d.seq = thread_state_i[sibling].seq;
      abort_d.cause = CAUSE_CONFLICT_SIB;
      abort_d.addr_valid = 1'b1;
      abort_d.addr = s1_line;
    end
    if (hold_q) begin
      update_valid_d = fix_update_valid;
      update_d = fix_update;
      abort_valid_d = fix_abort_valid;
      abort_d = fix_abort;
    end
  end

  // The update and abort leave flops in the next cycle, because the tag
  // answer arrives too late for another unit's input. A flash in this cycle
  // would have cleared the R bit, so the update of a flashed thread is dropped.
  assign read_flashed = update_d.kind == UPD_SET_READ
                        && (flash_i.rollback[update_d.thread] || flash_i.commit[update_d.thread]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_o <= 1'b0;
      update_o <= '0;
      abort_valid_o <= 1'b0;
      abort_o <= '0;
    end else begin
      update_valid_o <= update_valid_d && !read_flashed;
      update_o <= update_d;
      abort_valid_o <= abort_valid_d;
      abort_o <= abort_d;
    end
  end

  assign bank_valid_o = bank_read;
  assign bank_drop_o = bank_drop_q;
  assign bank_o = s1_bank;
  assign row_o = s1_row;
  assign addr_o = s1_q.addr;
  assign dirty_o = lookup_rsp_i.state.dirty && lookup_rsp_i.state.wr == '0;

  assign early_bank_valid_o = s1_valid_port_q && !hold_port_q;
  assign early_bank_o = s1_bank;
  assign claim_valid_o = s1_valid_port_q && !hold_port_q && !s1_q.error && !s1_doomed;
  assign claim_locked_o = locked_q;
  assign claim_bank_o = s1_bank;
  assign claim_addr_o = word_of(s1_q.addr);

  assign probe_t1_o.valid = s1_valid_port_q && !hold_port_q && !s1_q.error;
  assign probe_t1_o.addr = s1_line;
  assign probe_t1_o.thread = s1_q.thread;
  assign probe_t1_o.tracked = s1_q.tracked && s1_live;
  assign probe_t1_o.read_set = s1_q.tracked && s1_live;
  assign probe_t1_o.fresh = !late_q && !s1_q.wake;

  assign inflight_t1_o.valid = s1_valid_q && !s1_q.error;
  assign inflight_t1_o.addr = s1_line;
  assign inflight_t1_o.thread = s1_q.thread;
  // Liveness at acceptance keeps thread state off this output. The snoop
  // checks the thread again when it decides, and no new transaction of the
  // thread can start by then.
  assign inflight_t1_o.tracked = s1_q.tracked && s1_q.live;
  assign inflight_t1_o.store = 1'b0;

  always_comb begin
    s2_d = '0;
    s2_d.kind = s1_kind;
    s2_d.thread = s1_q.thread;
    s2_d.id = s1_q.id;
    s2_d.addr = s1_q.addr;
    s2_d.size = s1_q.size;
    s2_d.tracked = s1_q.tracked;
    s2_d.seq = s1_q.seq;
    s2_d.set = s1_set;
    s2_d.way = lookup_rsp_i.way;
    s2_d.dirty = lookup_rsp_i.state.dirty;
    s2_d.wr = lookup_rsp_i.state.wr;
    s2_d.victim_buffer = own_victim;
    s2_d.read_set = set_read;
    s2_d.wake = s1_q.wake;
    s2_d.queue_forward = s1_q.queue_forward;
    s2_d.queue_data = align_load(s1_q.queue_data, s1_q.addr, s1_q.size);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // A load held in T+1 keeps the buffer answer of its late T+1 cycle for T+2,
  // so that a store performed in that cycle, accepted no earlier than the
  // load, stays invisible to it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_late_q <= 1'b0;
    end else if (advance) begin
      s2_late_q <= s1_valid_q && late_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s1_valid_q && late_q) begin
      late_forward_q <= sdb_early_forward_i;
    end
  end

  // Copies of the pipe flops for the ports. The query is compared with every
  // buffer entry in the same cycle, and the hold and valid flops drive the
  // whole pipe, so the ports get flops of their own. A copy that holds takes
  // the value of the flop it follows instead of its own, so that synthesis
  // does not merge it back into that flop. The query is valid only for a
  // DATA load, the one kind that uses the answer, which also keeps its valid
  // apart from the T+2 valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_port_q     <= 1'b0;
      s1_valid_port_q <= 1'b0;
      s2_miss_q       <= 1'b0;
      query_valid_q   <= 1'b0;
    end else begin
      hold_port_q     <= advance && hold_d;
      s1_valid_port_q <= advance ? accept : s1_valid_q;
      if (advance) begin
        s2_miss_q     <= s1_valid_q && s1_kind == KIND_MISS;
        query_valid_q <= s1_valid_q && s1_kind == KIND_DATA;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s1_valid_q) begin
      query_q <= '{
          valid: 1'b1,
          set: s1_set,
          way: lookup_rsp_i.way,
          word: s1_q.addr[5:3],
          thread: s1_q.thread,
          bytes: load_bytes(s1_q.addr, s1_q.size)
      };
    end else begin
      query_q <= '{
          valid: 1'b1,
          set: s2_q.set,
          way: s2_q.way,
          word: s2_q.addr[5:3],
          thread: s2_q.thread,
          bytes: s2_bytes
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s1_valid_q) begin
      s2_q <= s2_d;
      s2_stored_q <= s1_stored;
      s2_tx_stored_q <= s1_stored && store_probe_i.tracked;
      s2_tx_writer_q <= store_probe_i.thread;
    end
  end

  // ===========================================================================
  // T+2: bank data, forwarding, miss and response
  // ===========================================================================

  // Check bits are decoded in the data array, not here
  // verilator lint_off UNUSEDSIGNAL
  code_t        code;
  // verilator lint_on UNUSEDSIGNAL
  logic         syndrome_nz;
  byte_mask_t   forward_mask;
  logic         forward_replay;
  logic         forward_covers;
  logic         needs_fix;
  logic         complete;
  load_status_e s2_status;
  word_t        s2_data;
  line_addr_t   s2_line;
  logic         s2_store_now;
  logic         s2_tx_stored;
  thread_t      s2_tx_writer;
  logic         s2_late_dirty;

  // A load held in T+2 keeps the forwarding answer of its hold cycle, so
  // that a store performed during the hold, and ordered after the load,
  // stays invisible to it.
  always_comb begin
    if (s2_held_q) begin
      forward = held_forward_q;
    end else if (s2_late_q) begin
      forward = late_forward_q;
    end else begin
      forward = sdb_forward_i;
    end
  end
  assign code = s2_held_q ? held_code_q : code_i;
  assign syndrome_nz = s2_held_q ? held_nz_q : syndrome_nz_i;
  assign s2_bytes = load_bytes(s2_q.addr, s2_q.size);
  assign complete = s2_valid_q && advance;

  always_comb begin
    sdb_query_o       = query_q;
    sdb_query_o.valid = query_valid_q;
  end

  // The bytes of a performed store lie over the bank word. A poisoned entry
  // is replayed and its poison then read from the bank, so that it is
  // reported on one path only.
  assign forward_mask = forward.hit ? forward.mask : '0;
  assign forward_replay = ((forward.multiple || forward.own_partial) && !s2_q.queue_forward)
                          || (forward.hit && forward.poison);
  assign forward_covers = (s2_bytes & ~forward_mask) == '0 || s2_q.queue_forward;

  assign miss_valid_o = s2_miss_q && !hold_port_q;

  always_comb begin
    miss_o = '0;
    miss_o.port = Port == 0 ? PORT_LD0 : PORT_LD1;
    miss_o.thread = s2_q.thread;
    miss_o.id = s2_q.id;
    miss_o.addr = s2_q.addr;
    miss_o.size = s2_q.size;
    miss_o.victim_buffer = s2_q.victim_buffer;
    miss_o.tracked = s2_q.tracked;
    miss_o.seq = s2_q.seq;
  end

  // A word that needed correction on a held load is replayed unless the
  // error was a single bit, because the update and abort ports belong to
  // the T+1 load in that cycle.
  assign needs_fix = s2_q.kind == KIND_DATA && !forward_replay && !forward_covers && syndrome_nz
                     && !s2_held_q;

  always_comb begin
    s2_status = LD_OK;
    s2_data   = '0;
    unique case (s2_q.kind)
      KIND_ERROR:   s2_status = LD_ERROR;
      KIND_ABORTED: s2_status = LD_ABORTED;
      KIND_REPLAY:  s2_status = LD_REPLAY;
      KIND_MISS:    s2_status = LD_REPLAY;
      default: begin
        if (forward_replay) begin
          s2_status = LD_REPLAY;
        end else if (s2_q.queue_forward) begin
          s2_data = s2_q.queue_data;
        end else if (forward_covers) begin
          s2_data = align_load(forward.data, s2_q.addr, s2_q.size);
        end else if (s2_held_q && held_nz_q) begin
          if (fix_uncorrectable_i || fix_poison_i) begin
            s2_status = LD_REPLAY;
          end else begin
            s2_data = align_load(merge_bytes(fix_data_i, forward.data, forward_mask), s2_q.addr,
                                 s2_q.size);
          end
        end else begin
          s2_data = align_load(merge_bytes(code[WordBits-1:0], forward.data, forward_mask),
                               s2_q.addr, s2_q.size);
        end
      end
    endcase
  end

  assign hold_d = complete && needs_fix;

  // Stores performed on the line since its lookup. A line that was outside
  // write sets and has taken only untracked stores is dirty now and still
  // outside them.
  assign s2_line = line_of(s2_q.addr);
  assign s2_store_now = store_probe_i.valid && store_probe_i.perform
                        && store_probe_i.addr == s2_line;
  assign s2_tx_stored = s2_tx_stored_q || (s2_store_now && store_probe_i.tracked);
  assign s2_tx_writer = s2_store_now && store_probe_i.tracked ? store_probe_i.thread
                                                             : s2_tx_writer_q;
  assign s2_late_dirty = (s2_stored_q || s2_store_now) && !s2_tx_stored && s2_q.wr == '0;

  assign probe_t2_o.valid = s2_valid_q;
  assign probe_t2_o.addr = line_of(s2_q.addr);
  assign probe_t2_o.thread = s2_q.thread;
  assign probe_t2_o.tracked = s2_q.tracked;
  assign probe_t2_o.read_set = s2_q.read_set;
  assign probe_t2_o.fresh = 1'b0;

  assign inflight_t2_o.valid = s2_valid_q && s2_q.kind != KIND_ERROR;
  assign inflight_t2_o.addr = line_of(s2_q.addr);
  assign inflight_t2_o.thread = s2_q.thread;
  assign inflight_t2_o.tracked = s2_q.tracked && s2_q.kind != KIND_ABORTED;
  assign inflight_t2_o.store = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      s2_held_q <= 1'b0;
      late_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
      s2_held_q <= hold_q && s2_valid_q;
      late_q <= hold_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_q) begin
      held_code_q <= code_i;
      held_nz_q <= syndrome_nz_i;
      held_forward_q <= sdb_forward_i;
    end
  end

  // ===========================================================================
  // T+3: corrected word and error policy
  // ===========================================================================

  // The lookup state is stale when a store was performed on the line in
  // T+1 or T+2. After untracked stores only, the line takes the dirty-line
  // policy and its word is poisoned in place. After a tracked store, the
  // line is in the write set of the store's thread, which is aborted as the
  // owner. When another port touches the line in this cycle, the invalidate
  // is skipped and the error is found again on the replay. The invalidate
  // itself goes out in the next cycle, and a store that reaches S2 then
  // gives way.
  assign fix_dirty = rsp_ctx_q.dirty || rsp_late_dirty_q;
  assign dirty_late_o = rsp_pending_q && rsp_late_dirty_q;
  assign fix_pending_o = hold_port_q;
  assign fix_line_o = line_of(rsp_ctx_q.addr);

  // Both ports can hold in one cycle for words of one line, and the T+1 probe
  // of a holding port is low. Port 1 then leaves the invalidate to port 0,
  // because two invalidates of one line must not meet at the state flops.
  logic peer_fix;

  if (Port == 0) begin : gen_no_peer_fix
    assign peer_fix = 1'b0;
  end else begin : gen_peer_fix
    assign peer_fix = peer_fix_pending_i && peer_fix_line_i == line_of(rsp_ctx_q.addr);
  end

  assign fix_collision = (peer_probe_i.valid && peer_probe_i.addr == line_of(
      rsp_ctx_q.addr
  )) || (store_probe_i.valid && store_probe_i.perform && store_probe_i.addr == line_of(
      rsp_ctx_q.addr
  )) || peer_fix;
  assign fix_owner = rsp_ctx_q.wr != '0 ? thread_t'(rsp_ctx_q.wr[1]) : rsp_tx_writer_q;

  always_comb begin
    fix_status = LD_OK;
    fix_data = '0;
    fix_update_valid = 1'b0;
    fix_update = '0;
    fix_abort_valid = 1'b0;
    fix_abort = '0;
    fix_abort.cause = CAUSE_ECC;
    fix_abort.addr_valid = 1'b1;
    fix_abort.addr = line_of(rsp_ctx_q.addr);
    fix_abort.thread = rsp_ctx_q.thread;
    fix_abort.seq = rsp_ctx_q.seq;
    if (fix_poison_i) begin
      fix_status = LD_POISON;
      fix_abort_valid = rsp_ctx_q.tracked;
    end else if (fix_uncorrectable_i && (rsp_ctx_q.wr != '0 || rsp_tx_stored_q)) begin
      fix_status = LD_REPLAY;
      fix_abort_valid = 1'b1;
      fix_abort.thread = fix_owner;
      fix_abort.seq = thread_state_i[fix_owner].seq;
    end else if (fix_uncorrectable_i && fix_dirty) begin
      fix_status = LD_POISON;
      fix_abort_valid = rsp_ctx_q.tracked;
    end else if (fix_uncorrectable_i) begin
      fix_status = LD_REPLAY;
      fix_update_valid = !fix_collision;
      fix_update.kind = UPD_INVALIDATE;
      fix_update.set = rsp_ctx_q.set;
      fix_update.way = rsp_ctx_q.way;
      fix_update.thread = rsp_ctx_q.thread;
      fix_update.addr = line_of(rsp_ctx_q.addr);
    end else begin
      fix_data = align_load(
        merge_bytes(
          fix_data_i, rsp_forward_data_q, rsp_forward_mask_q
        ),
        rsp_ctx_q.addr,
        rsp_ctx_q.size
      );
    end
    if (!(hold_q && rsp_pending_q)) begin
      fix_update_valid = 1'b0;
      fix_abort_valid  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q   <= 1'b0;
      rsp_pending_q <= 1'b0;
    end else if (hold_q) begin
      rsp_pending_q <= 1'b0;
    end else begin
      rsp_valid_q   <= complete;
      rsp_pending_q <= hold_d;
    end
  end

  // A tracked load answers ABORTED from the cycle in which its abort
  // notification is valid. The notification, doomed and a close all take
  // effect at the edge after the end flag of stv_abt, so the answer is decided
  // one cycle ahead and leaves flops. Data is zero in every answer but LD_OK.
  thread_t rsp_thread_d;
  seq_t    rsp_seq_d;
  logic    rsp_checked_d;
  logic    rsp_aborted_d;

  assign rsp_thread_d = complete ? s2_q.thread : rsp_ctx_q.thread;
  assign rsp_seq_d = complete ? s2_q.seq : rsp_ctx_q.seq;
  assign rsp_checked_d = complete ? s2_q.tracked && s2_q.kind != KIND_ERROR
                                  : rsp_ctx_q.tracked && rsp_ctx_q.kind != KIND_ERROR;
  assign rsp_aborted_d = rsp_checked_d && !(seq_live(
      thread_state_i[rsp_thread_d], rsp_seq_d
  ) && !thread_end_i[rsp_thread_d]);

  always_ff @(posedge clk_i) begin
    if (hold_q && rsp_pending_q) begin
      rsp_status_q <= rsp_aborted_d ? LD_ABORTED : fix_status;
      rsp_data_q   <= rsp_aborted_d ? '0 : fix_data;
    end else if (complete) begin
      rsp_ctx_q <= s2_q;
      rsp_late_dirty_q <= s2_late_dirty;
      rsp_tx_stored_q <= s2_tx_stored;
      rsp_tx_writer_q <= s2_tx_writer;
      rsp_forward_mask_q <= forward_mask;
      rsp_forward_data_q <= forward.data;
      rsp_status_q <= rsp_aborted_d ? LD_ABORTED : s2_status;
      rsp_data_q <= rsp_aborted_d ? '0 : s2_data;
    end
  end

  // A miss holds its response slot with LD_REPLAY until the MSHR answers in
  // the next cycle, and an accept empties the slot
  logic rsp_miss_q;
  logic rsp_done_q;
  logic rsp_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_miss_q <= 1'b0;
      rsp_done_q <= 1'b0;
    end else begin
      rsp_miss_q <= miss_valid_o;
      rsp_done_q <= complete;
    end
  end

  assign rsp_taken      = rsp_miss_q && miss_accept_i;
  assign miss_counted_o = rsp_taken && !rsp_ctx_q.wake;
  assign wake_done_o    = rsp_done_q && rsp_ctx_q.wake && !rsp_taken;
  assign miss_wait_o    = rsp_miss_q && !rsp_ctx_q.wake;
  assign miss_refused_o = rsp_miss_q && !miss_accept_i;
  assign miss_thread_o  = rsp_ctx_q.thread;
  assign miss_id_o      = rsp_ctx_q.id;
  assign miss_line_o    = line_of(rsp_ctx_q.addr);

  assign ld_rsp_valid_o = rsp_valid_q && !rsp_pending_q && !rsp_taken;
  always_comb begin
    ld_rsp_o = '0;
    ld_rsp_o.thread = rsp_ctx_q.thread;
    ld_rsp_o.id = rsp_ctx_q.id;
    ld_rsp_o.status = rsp_status_q;
    ld_rsp_o.data = rsp_data_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_no_double_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |=> !hold_q);

  a_pending_only_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_pending_q |-> hold_q);

  a_wake_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_valid_i && !wake_ready_o |=> wake_valid_i && $stable(
      wake_i
  ));

  a_live_seq_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && s1_q.live && thread_state_i[s1_q.thread].active
      |-> thread_state_i[s1_q.thread].seq == s1_q.seq);

  // A waiting load is live only while its own transaction runs
  a_wake_live_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_wake && miss_live_q[wake_q.thread][wake_q.id]
      |-> seq_live(
      thread_state_i[wake_q.thread], wake_q.seq
  ));

  a_miss_only_on_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) miss_valid_o |-> advance);

  // Every load that is not a miss answers within two cycles of T+2
  a_hit_responds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && s2_q.kind != KIND_MISS |=> ##[0:1] ld_rsp_valid_o);

  // A miss waits in the response slot for its answer, and a refused one
  // answers there
  a_miss_waits_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_valid_o |=> rsp_miss_q && rsp_valid_q && !rsp_pending_q && !hold_q);

  a_refused_miss_responds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_miss_q && !miss_accept_i
      |-> ld_rsp_valid_o && rsp_status_q inside {LD_REPLAY, LD_ABORTED});

  // A line written since the lookup is never invalidated for its error
  a_stored_line_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_q && rsp_pending_q && (rsp_late_dirty_q || rsp_tx_stored_q) |-> !fix_update_valid);

  // The port copies follow the pipe flops
  a_port_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_port_q == hold_q && rsp_pending_q == hold_q && s1_valid_port_q == s1_valid_q
      && ld_req_ready_o == (!hold_q && !wake_q_valid) && claim_valid_o == bank_free
      && wake_ready_o == (!wake_q_valid || take_wake)
      && miss_valid_o == (complete && s2_q.kind == KIND_MISS)
      && sdb_query_o.valid == (s2_valid_q && s2_q.kind == KIND_DATA)
      && (!s2_valid_q || sdb_query_o == {sdb_query_o.valid, s2_q.set, s2_q.way, s2_q.addr[5:3],
                                         s2_q.thread, s2_bytes}));

  a_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_rsp_valid_o |-> !$isunknown(ld_rsp_o));

  a_data_only_when_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ld_rsp_valid_o && ld_rsp_o.status != LD_OK |-> ld_rsp_o.data == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
