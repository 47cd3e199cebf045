// =============================================================================
// stv_sig_victim.sv : Write-set victim buffer with SECDED data
// =============================================================================

module stv_sig_victim
  import stv_pkg::*;
#(
    parameter stv_cfg_t Cfg             = StvDefaultCfg,
    parameter type      vb_insert_t     = stv_pkg::vb_insert_t,
    parameter type      line_read_rsp_t = stv_pkg::line_read_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups, answered one cycle later
    input  logic           [LookupPorts-1:0] lookup_valid_i,
    input  lookup_req_t    [LookupPorts-1:0] lookup_req_i,
    output vb_lookup_rsp_t [LookupPorts-1:0] lookup_rsp_o,

    // Insert
    input  logic       insert_valid_i,
    input  vb_insert_t insert_i,
    output logic       insert_ready_o,

    // Reads that free their entry
    input  logic           [VbReadPorts-1:0] read_valid_i,
    input  line_addr_t     [VbReadPorts-1:0] read_addr_i,
    input  thread_t                          read_owner_i,
    output logic           [VbReadPorts-1:0] read_ready_o,
    output logic           [VbReadPorts-1:0] read_rsp_valid_o,
    output line_read_rsp_t [VbReadPorts-1:0] read_rsp_o,

    // Committed-entry searches for misses, answered one cycle later
    input  line_addr_t [SearchPorts-1:0]              search_addr_i,
    output logic       [SearchPorts-1:0]              search_hit_o,
    output logic       [SearchPorts-1:0][Threads-1:0] search_owner_o,

    // Drain of committed entries
    output logic      drain_valid_o,
    output wb_alloc_t drain_o,
    input  logic      drain_ready_i,

    // Lines held by a swap-back, an eviction or a copy
    input line_lock_t [LockSlots-1:0] mshr_lock_i,

    // Flash and thread state
    input flash_t                      flash_i,
    input thread_state_t [Threads-1:0] thread_state_i,

    // Aborts: CAPACITY on a full buffer, ECC on a bad speculative line
    output logic       capacity_valid_o,
    output thread_t    capacity_thread_o,
    output logic       ecc_valid_o,
    output thread_t    ecc_thread_o,
    output line_addr_t ecc_addr_o,

    // Injection and errors
    input  logic              inject_valid_i,
    // The tag copy mask is for the tag array only.
    // verilator lint_off UNUSEDSIGNAL
    input  inject_cmd_t       inject_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic              inject_done_o,
    output logic              ce_valid_o,
    output logic              ue_valid_o,
    output paddr_t            error_addr_o,
    output logic        [7:0] error_syndrome_o
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned Entries = Cfg.VictimEntries;
  localparam int unsigned IndexBits = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned RamWidth = LineWords * CodeBits;
  localparam int unsigned WordIndexBits = $clog2(LineWords);
  localparam int unsigned CapacityRearm = 3;

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [Entries-1:0] entry_mask_t;

  typedef enum logic [1:0] {
    DEST_MSHR  = 2'd0,
    DEST_SNP   = 2'd1,
    DEST_DRAIN = 2'd2
  } read_dest_e;

  function automatic index_t index_of(entry_mask_t mask);
    index_t index;
    index = '0;
    for (int unsigned entry = Entries; entry > 0; entry--) begin
      if (mask[entry-1]) begin
        index = index_t'(entry - 1);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Entry flops
  // ===========================================================================

  entry_mask_t               valid_q;
  entry_mask_t               committed_q;
  entry_mask_t               owner_q;
  line_addr_t                addr_q           [Entries];

  entry_mask_t               free_mask;
  entry_mask_t               committed_mask;
  entry_mask_t [Threads-1:0] speculative_mask;
  logic                      any_free;
  logic                      any_committed;
  index_t                    alloc_index;

  assign free_mask = ~valid_q;
  assign committed_mask = valid_q & committed_q;
  assign any_free = |free_mask;
  assign any_committed = |committed_mask;
  assign alloc_index = index_of(free_mask);

  for (genvar thread = 0; thread < Threads; thread++) begin : gen_speculative
    assign speculative_mask[thread] = valid_q & ~committed_q & (thread == 0 ? ~owner_q : owner_q);
  end

  // ===========================================================================
  // RAM port arbitration
  // ===========================================================================

  // One RAM access per cycle: snoop read, swap-back read, insert, drain read.
  // A read is judged in the cycle it is offered and answered from flops in
  // the next one, and the insert ready is given only for a cycle that no
  // answered read takes.
  entry_mask_t [VbReadPorts-1:0] read_match;
  entry_mask_t [VbReadPorts-1:0] read_match_next;
  logic        [VbReadPorts-1:0] read_pending;
  index_t      [VbReadPorts-1:0] read_pending_index;
  logic        [VbReadPorts-1:0] read_pending_q;
  index_t      [VbReadPorts-1:0] read_index_q;
  logic        [VbReadPorts-1:0] read_accept;
  logic                          read_any;
  index_t                        read_any_index;
  logic                          insert_ready_q;
  logic                          insert_accept;
  logic                          insert_drop;
  logic                          insert_commit;
  logic                          insert_store;
  logic                          drain_start;
  index_t                        drain_start_index;

  logic                          drain_busy_q;
  index_t                        drain_index_q;
  line_addr_t                    drain_addr_q;
  logic                          drain_cancel;
  logic                          drain_done;
  entry_mask_t                   rollback_mask;
  entry_mask_t                   insert_onehot;
  entry_mask_t                   leave_mask;
  entry_mask_t                   valid_next;

  assign read_ready_o[VbReadSnp]  = read_pending_q[VbReadSnp];
  assign read_ready_o[VbReadMshr] = read_pending_q[VbReadMshr] && !read_pending_q[VbReadSnp];
  // The MSHR read is withdrawn in a cycle that rolls back its miss's thread
  logic [VbReadPorts-1:0] read_valid;

  always_comb begin
    read_valid = read_valid_i;
    if (flash_i.rollback[read_owner_i]) begin
      read_valid[VbReadMshr] = 1'b0;
    end
  end

  assign read_accept = read_valid & read_ready_o;
  assign read_any = |read_accept;
  assign read_any_index = read_accept[VbReadSnp] ? read_index_q[VbReadSnp] :
                                                   read_index_q[VbReadMshr];

  // An insert whose owner rolls back at this edge is taken and dropped. One
  // whose owner commits at this edge is stored committed.
  assign insert_ready_o = insert_ready_q;
  assign insert_accept = insert_valid_i && insert_ready_q;
  assign insert_drop = flash_i.rollback[insert_i.owner];
  assign insert_commit = flash_i.commit[insert_i.owner];
  assign insert_store = insert_accept && !insert_drop;

  assign drain_start = !drain_busy_q && any_committed && !read_any && !insert_store;
  assign drain_start_index = index_of(committed_mask);

  // A read of the entry being drained takes the line, and the drain gives up
  assign drain_cancel = drain_busy_q && read_any && read_any_index == drain_index_q;

  always_comb begin
    insert_onehot = '0;
    if (insert_store) begin
      insert_onehot[alloc_index] = 1'b1;
    end
    leave_mask = rollback_mask;
    if (read_any) begin
      leave_mask[read_any_index] = 1'b1;
    end
    if (drain_done) begin
      leave_mask[drain_index_q] = 1'b1;
    end
    valid_next = (valid_q & ~leave_mask) | insert_onehot;
  end

  // The entries are compared as they will be after this edge
  for (genvar port = 0; port < VbReadPorts; port++) begin : gen_read_match
    always_comb begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        read_match[port][entry] = valid_q[entry] && addr_q[entry] == read_addr_i[port];
        read_match_next[port][entry] = valid_next[entry] &&
            (insert_onehot[entry] ? insert_i.addr : addr_q[entry]) == read_addr_i[port];
      end
    end
    assign read_pending[port] = read_valid[port] && |read_match_next[port];
    assign read_pending_index[port] = index_of(read_match_next[port]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= '0;
      read_index_q   <= '0;
      insert_ready_q <= 1'b0;
    end else begin
      read_pending_q <= read_pending;
      read_index_q   <= read_pending_index;
      insert_ready_q <= |(~valid_next) && !(|read_pending);
    end
  end

  // A committed entry can still be claimed by a swap-back that the MSHR took
  // while it was speculative. The drain holds the line back while the MSHR
  // lock names it, and the swap-back read then cancels the drain. The lock
  // is up in the cycle after the MSHR takes the miss, before a drain started
  // at the commit can hand the line over. The drain valid leaves a flop, so
  // the lock, a read and a pipe lookup that hits the entry each hold it back
  // from the next cycle, and the lookup does so for HoldCycles more cycles
  // while its miss takes an MSHR and raises the lock.
  localparam int unsigned HoldCycles = 3;

  logic                                  drain_locked;
  logic                                  drain_blocked;
  logic                                  drain_looked;
  logic                                  drain_load;
  logic                                  drain_full_next;
  line_addr_t                            drain_addr_next;
  logic       [$clog2(HoldCycles+1)-1:0] drain_hold_q;
  logic                                  drain_valid_q;

  always_comb begin
    drain_locked = 1'b0;
    for (int unsigned slot = 0; slot < LockSlots; slot++) begin
      if (mshr_lock_i[slot].valid && mshr_lock_i[slot].addr == drain_addr_next) begin
        drain_locked = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  entry_mask_t commit_mask;

  always_comb begin
    commit_mask   = '0;
    rollback_mask = '0;
    for (int unsigned thread = 0; thread < Threads; thread++) begin
      if (flash_i.commit[thread]) begin
        commit_mask = commit_mask | speculative_mask[thread];
      end
      if (flash_i.rollback[thread]) begin
        rollback_mask = rollback_mask | speculative_mask[thread];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      committed_q <= '0;
      owner_q     <= '0;
    end else begin
      committed_q <= committed_q | commit_mask;
      valid_q     <= valid_q & ~rollback_mask;

      if (read_any) begin
        valid_q[read_any_index] <= 1'b0;
      end
      if (drain_done) begin
        valid_q[drain_index_q] <= 1'b0;
      end
      if (insert_store) begin
        valid_q[alloc_index]     <= 1'b1;
        committed_q[alloc_index] <= insert_commit;
        owner_q[alloc_index]     <= insert_i.owner;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_store) begin
      addr_q[alloc_index] <= insert_i.addr;
    end
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================

  // The compare runs against this cycle's entries and is corrected next cycle
  // by the entries that left, plus the one inserted at this edge.
  entry_mask_t [LookupPorts-1:0] lookup_match;
  entry_mask_t [LookupPorts-1:0] lookup_match_q;
  logic        [LookupPorts-1:0] lookup_valid_q;
  entry_mask_t [LookupPorts-1:0] lookup_hit;

  for (genvar port = 0; port < LookupPorts; port++) begin : gen_lookup
    entry_mask_t hit_mask;

    always_comb begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        lookup_match[port][entry] = valid_q[entry] && addr_q[entry] == lookup_req_i[port].addr;
      end
      if (insert_i.addr == lookup_req_i[port].addr) begin
        lookup_match[port] = lookup_match[port] | insert_onehot;
      end
    end

    assign hit_mask = lookup_match_q[port] & valid_q;
    assign lookup_hit[port] = lookup_valid_q[port] ? hit_mask : '0;
    assign lookup_rsp_o[port].hit = lookup_valid_q[port] && |hit_mask;
    assign lookup_rsp_o[port].owner = |(hit_mask & owner_q);
    assign lookup_rsp_o[port].committed = |(hit_mask & committed_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= '0;
      lookup_match_q <= '0;
    end else begin
      lookup_valid_q <= lookup_valid_i;
      lookup_match_q <= lookup_match;
    end
  end

  // ===========================================================================
  // Committed-entry search
  // ===========================================================================

  // A miss to a committed line waits for its writeback, as one that finds the
  // line in the writeback buffer does. The answer leaves flops and describes
  // the entries of the next cycle: entries that commit at this edge and an
  // insert stored committed count as committed. The entry stays valid until
  // the writeback buffer takes it, so the two searches always overlap.
  // Speculative entries are answered per owner, because a commit in the next
  // cycle makes them committed before the miss can see them here.
  logic [SearchPorts-1:0]              search_hit;
  logic [SearchPorts-1:0]              search_hit_q;
  logic [SearchPorts-1:0][Threads-1:0] search_owner;
  logic [SearchPorts-1:0][Threads-1:0] search_owner_q;

  always_comb begin
    for (int unsigned search = 0; search < SearchPorts; search++) begin
      entry_mask_t line_match;
      logic        insert_match;

      for (int unsigned entry = 0; entry < Entries; entry++) begin
        line_match[entry] = valid_q[entry] && addr_q[entry] == search_addr_i[search];
      end
      insert_match = insert_store && insert_i.addr == search_addr_i[search];

      search_hit[search] = |(line_match & (committed_q | commit_mask)) ||
          (insert_match && insert_commit);
      for (int unsigned thread = 0; thread < Threads; thread++) begin
        search_owner[search][thread] =
            |(line_match & speculative_mask[thread] & ~commit_mask & ~rollback_mask) ||
            (insert_match && !insert_commit && insert_i.owner == thread_t'(thread));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_hit_q   <= '0;
      search_owner_q <= '0;
    end else begin
      search_hit_q   <= search_hit;
      search_owner_q <= search_owner;
    end
  end

  assign search_hit_o   = search_hit_q;
  assign search_owner_o = search_owner_q;

  // ===========================================================================
  // Data RAM
  // ===========================================================================

  logic                  ram_req;
  logic                  ram_we;
  index_t                ram_addr;
  logic   [RamWidth-1:0] ram_wdata;
  logic   [RamWidth-1:0] ram_rdata;
  logic   [CodeBits-1:0] inject_mask;
  logic                  inject;

  // Injection into word 0 of the next line written. The done pulse leaves a
  // flop, so the command is still offered in the cycle after the flip and
  // must not land a second time.
  logic                  inject_done_q;

  assign inject = inject_valid_i && inject_i.target == INJ_VB && insert_store && !inject_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_done_q <= 1'b0;
    end else begin
      inject_done_q <= inject;
    end
  end

  assign inject_done_o = inject_done_q;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < CodeBits; bit_index++) begin
      inject_mask[bit_index] = (inject_i.bits[0] && int'(inject_i.pos0) == bit_index) ||
          (inject_i.bits[1] && int'(inject_i.pos1) == bit_index);
    end
  end

  for (genvar word = 0; word < LineWords; word++) begin : gen_encode
    code_t code;

    stv_secded_enc u_enc (
        .data_i  (insert_i.data[word*WordBits+:WordBits]),
        .poison_i(insert_i.poison[word]),
        .code_o  (code)
    );

    if (word == 0) begin : gen_inject
      assign ram_wdata[0+:CodeBits] = code ^ (inject ? inject_mask : '0);
    end else begin : gen_plain
      assign ram_wdata[word*CodeBits+:CodeBits] = code;
    end
  end

  assign ram_req  = read_any || insert_store || drain_start;
  assign ram_we   = !read_any && insert_store;
  assign ram_addr = read_any ? read_any_index : (ram_we ? alloc_index : drain_start_index);

  stv_ram_1rw #(
      .Depth(Entries),
      .Width(RamWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  // Stage 1 is the RAM read, stage 2 holds the decoded line.
  logic                           read1_valid_q;
  read_dest_e                     read1_dest_q;
  logic                           read1_speculative_q;
  thread_t                        read1_owner_q;
  line_addr_t                     read1_addr_q;

  logic                           read2_valid_q;
  read_dest_e                     read2_dest_q;
  logic                           read2_speculative_q;
  thread_t                        read2_owner_q;
  line_addr_t                     read2_addr_q;
  line_data_t                     read2_data_q;
  line_mask_t                     read2_poison_q;
  line_mask_t                     read2_corrected_q;
  line_mask_t                     read2_uncorrectable_q;
  code_t                          read2_error_code_q;
  logic       [WordIndexBits-1:0] read2_error_word_q;

  line_data_t                     decoded_data;
  line_mask_t                     decoded_corrected;
  line_mask_t                     decoded_uncorrectable;
  line_mask_t                     decoded_poison;
  // Every non-zero syndrome shows up in one of the three flags below.
  // verilator lint_off UNUSEDSIGNAL
  line_mask_t                     decoded_error;
  // verilator lint_on UNUSEDSIGNAL
  logic       [WordIndexBits-1:0] error_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_valid_q       <= 1'b0;
      read1_dest_q        <= DEST_MSHR;
      read1_speculative_q <= 1'b0;
      read1_owner_q       <= '0;
      read1_addr_q        <= '0;
    end else begin
      read1_valid_q <= read_any || drain_start;
      if (read_any) begin
        read1_dest_q        <= read_accept[VbReadSnp] ? DEST_SNP : DEST_MSHR;
        read1_speculative_q <= !committed_q[read_any_index];
        read1_owner_q       <= owner_q[read_any_index];
        read1_addr_q        <= addr_q[read_any_index];
      end else if (drain_start) begin
        read1_dest_q        <= DEST_DRAIN;
        read1_speculative_q <= 1'b0;
        read1_owner_q       <= owner_q[drain_start_index];
        read1_addr_q        <= addr_q[drain_start_index];
      end
    end
  end

  for (genvar word = 0; word < LineWords; word++) begin : gen_decode
    stv_secded_dec u_dec (
        .code_i            (ram_rdata[word*CodeBits+:CodeBits]),
        .data_o            (decoded_data[word*WordBits+:WordBits]),
        .syndrome_nonzero_o(decoded_error[word]),
        .corrected_o       (decoded_corrected[word]),
        .uncorrectable_o   (decoded_uncorrectable[word]),
        .poison_o          (decoded_poison[word])
    );
  end

  always_comb begin
    error_word = '0;
    for (int unsigned word = LineWords; word > 0; word--) begin
      if (decoded_corrected[word-1] || decoded_uncorrectable[word-1]) begin
        error_word = (WordIndexBits)'(word - 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read2_valid_q         <= 1'b0;
      read2_dest_q          <= DEST_MSHR;
      read2_speculative_q   <= 1'b0;
      read2_owner_q         <= '0;
      read2_addr_q          <= '0;
      read2_corrected_q     <= '0;
      read2_uncorrectable_q <= '0;
      read2_error_word_q    <= '0;
    end else begin
      read2_valid_q <= read1_valid_q;
      if (read1_valid_q) begin
        read2_dest_q          <= read1_dest_q;
        read2_speculative_q   <= read1_speculative_q;
        read2_owner_q         <= read1_owner_q;
        read2_addr_q          <= read1_addr_q;
        read2_corrected_q     <= decoded_corrected;
        read2_uncorrectable_q <= decoded_uncorrectable;
        read2_error_word_q    <= error_word;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read1_valid_q) begin
      read2_data_q       <= decoded_data;
      read2_poison_q     <= decoded_poison | decoded_uncorrectable;
      read2_error_code_q <= ram_rdata[error_word*CodeBits+:CodeBits];
    end
  end

  for (genvar port = 0; port < VbReadPorts; port++) begin : gen_read_rsp
    assign read_rsp_valid_o[port] = read2_valid_q &&
        read2_dest_q == ((port == VbReadSnp) ? DEST_SNP : DEST_MSHR);
    assign read_rsp_o[port].data = read2_data_q;
    assign read_rsp_o[port].poison = read2_poison_q;
    assign read_rsp_o[port].corrected = read2_corrected_q;
  end

  // ===========================================================================
  // Drain
  // ===========================================================================

  logic       drain_full_q;
  line_data_t drain_data_q;
  line_mask_t drain_poison_q;

  assign drain_o.kind = WB_KIND_FULL;
  assign drain_o.addr = drain_addr_q;
  assign drain_o.data = drain_data_q;
  assign drain_o.poison = drain_poison_q;
  assign drain_valid_o = drain_valid_q;
  assign drain_done = drain_valid_q && drain_ready_i;

  assign drain_load = read2_valid_q && read2_dest_q == DEST_DRAIN && drain_busy_q && !drain_cancel;
  assign drain_full_next = (drain_full_q || drain_load) && !drain_done && !drain_cancel;
  assign drain_addr_next = drain_load ? read2_addr_q : drain_addr_q;

  always_comb begin
    drain_looked = 1'b0;
    for (int unsigned port = 0; port < LookupPorts; port++) begin
      if (port != LookupSnp && lookup_hit[port][drain_index_q]) begin
        drain_looked = 1'b1;
      end
    end
  end

  always_comb begin
    drain_blocked = drain_locked || drain_looked || drain_hold_q != '0;
    for (int unsigned port = 0; port < VbReadPorts; port++) begin
      if (read_valid[port] && read_match[port][drain_index_q]) begin
        drain_blocked = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_busy_q  <= 1'b0;
      drain_index_q <= '0;
      drain_full_q  <= 1'b0;
      drain_addr_q  <= '0;
      drain_valid_q <= 1'b0;
      drain_hold_q  <= '0;
    end else begin
      drain_full_q  <= drain_full_next;
      drain_addr_q  <= drain_addr_next;
      drain_valid_q <= drain_full_next && !drain_blocked;
      if (drain_start) begin
        drain_busy_q  <= 1'b1;
        drain_index_q <= drain_start_index;
      end
      if (drain_done || drain_cancel) begin
        drain_busy_q <= 1'b0;
      end
      if (drain_busy_q && drain_looked) begin
        drain_hold_q <= ($clog2(HoldCycles + 1))'(HoldCycles);
      end else if (drain_hold_q != '0) begin
        drain_hold_q <= drain_hold_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read2_valid_q && read2_dest_q == DEST_DRAIN) begin
      drain_data_q   <= read2_data_q;
      drain_poison_q <= read2_poison_q;
    end
  end

  // ===========================================================================
  // Capacity
  // ===========================================================================

  // Every entry speculative: abort the evicting owner, or the sibling when the
  // owner holds the token and the sibling owns entries. The request is
  // repeated only after the abort has had time to free entries.
  thread_t                               capacity_victim;
  logic                                  capacity_full;
  logic    [$clog2(CapacityRearm+1)-1:0] capacity_wait_q;

  assign capacity_full = insert_valid_i && !any_free && !any_committed;
  assign capacity_victim = (thread_state_i[insert_i.owner].escalated &&
                            |speculative_mask[!insert_i.owner]) ? !insert_i.owner : insert_i.owner;
  assign capacity_valid_o = capacity_full && capacity_wait_q == '0;
  assign capacity_thread_o = capacity_victim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capacity_wait_q <= '0;
    end else if (capacity_valid_o) begin
      capacity_wait_q <= ($clog2(CapacityRearm + 1))'(CapacityRearm);
    end else if (capacity_wait_q != '0) begin
      capacity_wait_q <= capacity_wait_q - 1'b1;
    end
  end

  // ===========================================================================
  // Errors
  // ===========================================================================

  logic read2_any_ue;

  assign read2_any_ue = |read2_uncorrectable_q;
  assign ecc_valid_o = read2_valid_q && read2_speculative_q && read2_any_ue;
  assign ecc_thread_o = read2_owner_q;
  assign ecc_addr_o = read2_addr_q;

  assign ce_valid_o = read2_valid_q && |read2_corrected_q;
  assign ue_valid_o = read2_valid_q && read2_any_ue;
  assign error_addr_o = {read2_addr_q, read2_error_word_q, 3'b000};
  assign error_syndrome_o = stv_secded_pkg::check_bits(
      read2_error_code_q[WordBits-1:0]
  ) ^ read2_error_code_q[CodeBits-1:WordBits];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET

  entry_mask_t insert_match;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      insert_match[entry] = valid_q[entry] && addr_q[entry] == insert_i.addr;
    end
  end

  // Checked at every insert, this keeps at most one entry per line
  a_one_entry_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_store |-> insert_match == '0);

  a_drain_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_valid_o && !drain_ready_i && !drain_cancel |=> drain_full_q);

  a_drain_not_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_done |-> !drain_locked);

  // The line handed to the writeback buffer leaves the buffer at this edge
  a_drain_frees_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_done |-> valid_q[drain_index_q] && addr_q[drain_index_q] == drain_addr_q);

  // A committed entry leaves only through the drain handshake or a read
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_committed_exit
    a_committed_exit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[entry] && committed_q[entry] && !(drain_done && drain_index_q == index_t'(entry)) &&
        !(read_any && read_any_index == index_t'(entry)) |=> valid_q[entry]);
  end

  a_read_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_any |-> valid_q[read_any_index]);

  a_ram_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {read_any, insert_store, drain_start}
  ));

  // The readies answer the requests of the cycle before
  for (genvar port = 0; port < VbReadPorts; port++) begin : gen_read_answer
    a_read_ready_asked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_ready_o[port] |-> $past(
        read_valid[port]
    ));

    a_read_ready_present :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_accept[port] |-> valid_q[read_index_q[port]] &&
        addr_q[read_index_q[port]] == read_addr_i[port]);
  end

  a_insert_ready_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_ready_o |-> any_free && !read_any);

  a_drain_valid_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_valid_o |-> drain_full_q);

  a_drain_not_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_done |-> !drain_cancel);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
