// =============================================================================
// stv_req_sdb.sv : Store data buffer, merge, forwarding and drain
// =============================================================================

module stv_req_sdb
  import stv_pkg::*;
  import stv_req_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Performed stores from S2
    input  logic       push_valid_i,
    input  sdb_push_t  push_i,
    output logic       ready_o,
    input  copy_keep_t release_i,

    // Commit flashes need no action here
    // verilator lint_off UNUSEDSIGNAL
    input  flash_t               flash_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic   [Threads-1:0] thread_pending_o,

    // Forwarding, the T+2 queries of both pipes and their T+1 checks
    input  sdb_query_t [1:0] query_i,
    output forward_t   [1:0] forward_o,
    input  sdb_query_t [1:0] early_query_i,
    output forward_t   [1:0] early_forward_o,

    // Bank access, away from the banks the T+1 loads may read
    input  logic       [        Banks-1:0] load_banks_i,
    output logic                           rd_valid_o,
    output line_addr_t                     rd_line_o,
    output logic       [     BankBits-1:0] rd_bank_o,
    output logic       [row_bits(Cfg)-1:0] rd_row_o,
    input  logic                           rd_grant_i,
    input  logic                           rd_code_valid_i,
    input  code_t                          rd_code_i,
    output logic                           wr_valid_o,
    output logic       [     BankBits-1:0] wr_bank_o,
    output logic       [row_bits(Cfg)-1:0] wr_row_o,
    output code_t                          wr_code_o,
    input  logic                           wr_grant_i,

    // An uncorrectable word under a tracked partial store aborts its owner
    output logic       ecc_abort_valid_o,
    output thread_t    ecc_abort_thread_o,
    output line_addr_t ecc_abort_line_o,
    input  logic       ecc_abort_taken_i,

    // Whole-line readers
    output sdb_slot_t [Cfg.StoreBufferEntries-1:0] slot_o,
    // The drain names no waiting entry
    // verilator lint_off UNUSEDSIGNAL
    input  sdb_slot_t                              line_drain_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned Entries = Cfg.StoreBufferEntries;
  localparam int unsigned IndexBits = Entries > 1 ? $clog2(Entries) : 1;
  localparam int unsigned WayBits = way_bits(Cfg);
  localparam int unsigned RowBits = row_bits(Cfg);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [RowBits-1:0] row_t;
  typedef stv_secded_pkg::syndrome_t check_t;

  typedef struct packed {
    line_addr_t         line;
    set_t               set;
    way_t               way;
    word_index_t        word;
    word_t              data;
    byte_mask_t         mask;
    logic [Threads-1:0] owners;
    thread_t            thread;
    logic               tracked;
    logic               poison;
  } entry_t;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  // merged: the whole word is known and can be written. reading: a bank read
  // of the word is in flight. older: entries of the same word that must
  // reach the bank first. waiting: the entry is not written until the clean
  // copy of its line has read the line.
  entry_mask_t valid_q;
  entry_mask_t waiting_q;
  entry_mask_t merged_q;
  entry_mask_t reading_q;
  entry_mask_t older_q   [Entries];
  entry_t      entries_q [Entries];
  check_t      check_q   [Entries];

  // The helpers take a whole entry and read a few of its fields
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic same_word(entry_t entry, set_t set, way_t way, word_index_t word);
    return entry.set == set && entry.way == way && entry.word == word;
  endfunction

  function automatic logic [BankBits-1:0] bank_of(entry_t entry);
    return {entry.set[0], entry.word};
  endfunction

  function automatic row_t row_of(entry_t entry);
    return row_t'(((32'(entry.set) >> 1) << WayBits) | 32'(entry.way));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Push: combine with the youngest entry of the word or allocate
  // ===========================================================================

  entry_mask_t push_match;
  entry_mask_t push_combine;
  entry_mask_t released;
  entry_mask_t waiting;
  logic        push_waiting;
  entry_mask_t free;
  entry_mask_t alloc;
  entry_mask_t dropped;

  // A rollback drops the tracked entries of its thread that are not written
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      dropped[i] = valid_q[i] && entries_q[i].tracked && flash_i.rollback[entries_q[i].thread];
    end
  end

  // A release takes effect in its own cycle, also for a store pushed then
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      released[i] = release_i.valid && entries_q[i].set == release_i.set
                    && entries_q[i].way == release_i.way;
    end
  end

  assign waiting = waiting_q & ~released;
  assign push_waiting = push_i.waiting
                        && !(release_i.valid && push_i.set == release_i.set
                             && push_i.way == release_i.way);

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      push_match[i] = valid_q[i] && same_word(entries_q[i], push_i.set, push_i.way, push_i.word);
    end
    push_combine = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      // The youngest entry of the word is the one no other match waits behind.
      // A waiting store never combines into an entry that may be written.
      if (push_match[i] && !dropped[i] && entries_q[i].tracked == push_i.tracked
          && waiting[i] == push_waiting
          && (!push_i.tracked || entries_q[i].thread == push_i.thread)) begin
        push_combine[i] = 1'b1;
        for (int unsigned j = 0; j < Entries; j++) begin
          if (push_match[j] && older_q[j][i]) begin
            push_combine[i] = 1'b0;
          end
        end
      end
    end
    free  = ~valid_q;
    alloc = '0;
    if (push_valid_i && push_combine == '0) begin
      for (int i = Entries - 1; i >= 0; i--) begin
        if (free[i]) begin
          alloc = entry_mask_t'(1) << i;
        end
      end
    end
  end

  assign ready_o = |free;

  // ===========================================================================
  // Bank requests, picked a cycle ahead
  // ===========================================================================

  // The read and write requests leave from flops. Each cycle the next pick
  // is formed twice, once as if this cycle's request is granted and once as
  // if it is refused, and the grant only selects between the two.
  entry_mask_t draining;
  entry_mask_t blocked;
  entry_mask_t read_base;
  entry_mask_t write_base;
  entry_mask_t read_issue_q;
  entry_mask_t write_issue_q;
  entry_mask_t written_q;
  index_t      read_index;
  index_t      write_index;
  logic        read_done;
  logic        write_done;
  logic        merge_valid;
  index_t      merge_index_q;
  logic        drain_valid_q;
  set_t        drain_set_q;
  way_t        drain_way_q;

  // The drain only steers the next pick, so it is taken from a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
      drain_set_q   <= '0;
      drain_way_q   <= '0;
    end else begin
      drain_valid_q <= line_drain_i.valid;
      drain_set_q   <= line_drain_i.set;
      drain_way_q   <= line_drain_i.way;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      draining[i] = drain_valid_q && entries_q[i].set == drain_set_q
                    && entries_q[i].way == drain_way_q;
      blocked[i] = (older_q[i] & valid_q) != '0;
    end
  end

  assign read_base  = valid_q & ~merged_q & ~reading_q & ~blocked & ~dropped & ~written_q;
  assign write_base = valid_q & merged_q & ~waiting & ~blocked & ~dropped & ~written_q;

  // Preference: entries a whole-line reader waits for, then entries whose
  // bank the loads leave free, each round-robin from the last pick.
  function automatic entry_mask_t pick_first(entry_mask_t eligible, entry_mask_t urgent,
                                             entry_mask_t bank_free, index_t start);
    entry_mask_t from;
    entry_mask_t pick;
    if ((eligible & urgent & bank_free) != '0) begin
      from = eligible & urgent & bank_free;
    end else if ((eligible & bank_free) != '0) begin
      from = eligible & bank_free;
    end else if ((eligible & urgent) != '0) begin
      from = eligible & urgent;
    end else begin
      from = eligible;
    end
    pick = '0;
    for (int i = 2 * Entries - 1; i >= 0; i--) begin
      if (i >= int'(start) && from[i%Entries]) begin
        pick = entry_mask_t'(1) << (i % Entries);
      end
    end
    return pick;
  endfunction

  function automatic index_t index_of(entry_mask_t onehot);
    index_t index;
    index = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (onehot[i]) begin
        index = index_t'(i);
      end
    end
    return index;
  endfunction

  function automatic index_t after(index_t index);
    return index == index_t'(Entries - 1) ? '0 : index + 1'b1;
  endfunction

  entry_mask_t bank_free;
  index_t      read_start_q;
  index_t      write_start_q;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      bank_free[i] = !load_banks_i[bank_of(entries_q[i])];
    end
  end

  assign read_index  = index_of(read_issue_q);
  assign write_index = index_of(write_issue_q);
  assign read_done   = rd_valid_o && rd_grant_i;
  assign write_done  = wr_valid_o && wr_grant_i;

  // Next picks. A refused request is kept while its entry stays eligible.
  entry_mask_t read_next_granted;
  entry_mask_t read_next_refused;
  entry_mask_t write_next_granted;
  entry_mask_t write_next_refused;

  always_comb begin
    read_next_granted =
        pick_first(read_base & ~read_issue_q, draining, bank_free, after(read_index));
    if ((read_issue_q & read_base) != '0) begin
      read_next_refused = read_issue_q;
    end else begin
      read_next_refused = pick_first(read_base, draining, bank_free, read_start_q);
    end
    write_next_granted =
        pick_first(write_base & ~write_issue_q, draining, bank_free, after(write_index));
    if ((write_issue_q & write_base) != '0) begin
      write_next_refused = write_issue_q;
    end else begin
      write_next_refused = pick_first(write_base, draining, bank_free, write_start_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_issue_q  <= '0;
      write_issue_q <= '0;
      read_start_q  <= '0;
      write_start_q <= '0;
    end else begin
      read_issue_q  <= read_done ? read_next_granted : read_next_refused;
      write_issue_q <= write_done ? write_next_granted : write_next_refused;
      if (read_done) begin
        read_start_q <= after(read_index);
      end
      if (write_done) begin
        write_start_q <= after(write_index);
      end
    end
  end

  // The check bits are kept with each entry, so no encoder sits between the
  // flops and the port.
  always_comb begin
    rd_line_o = '0;
    rd_bank_o = '0;
    rd_row_o  = '0;
    wr_bank_o = '0;
    wr_row_o  = '0;
    wr_code_o = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (read_issue_q[i]) begin
        rd_line_o = rd_line_o | entries_q[i].line;
        rd_bank_o = rd_bank_o | bank_of(entries_q[i]);
        rd_row_o  = rd_row_o | row_of(entries_q[i]);
      end
      if (write_issue_q[i]) begin
        wr_bank_o = wr_bank_o | bank_of(entries_q[i]);
        wr_row_o  = wr_row_o | row_of(entries_q[i]);
        wr_code_o = wr_code_o | {check_q[i], entries_q[i].data};
      end
    end
  end

  assign rd_valid_o  = read_issue_q != '0;
  assign wr_valid_o  = write_issue_q != '0;

  // The read word comes back when the data unit flags it, one cycle after
  // the grant or two when a load took the bank in the grant cycle.
  assign merge_valid = rd_code_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_index_q <= '0;
    end else if (read_done) begin
      merge_index_q <= read_index;
    end
  end

  // ===========================================================================
  // Merge: correct the read word and fill the bytes not stored
  // ===========================================================================

  word_t merge_word;
  logic  merge_uncorrectable;
  logic  merge_poison;
  logic  merge_live;

  logic  merge_nonzero;
  logic  merge_corrected;

  stv_secded_dec u_merge_dec (
      .code_i            (rd_code_i),
      .data_o            (merge_word),
      .syndrome_nonzero_o(merge_nonzero),
      .corrected_o       (merge_corrected),
      .uncorrectable_o   (merge_uncorrectable),
      .poison_o          (merge_poison)
  );

  // The merge only lands on the entry that issued the read, which is still
  // marked reading unless a rollback dropped it.
  assign merge_live = merge_valid && valid_q[merge_index_q] && reading_q[merge_index_q]
                      && !dropped[merge_index_q];

  // The line of a tracked store is in its write set, so an uncorrectable
  // word found under it aborts the owner with ECC, and the rollback drops
  // the entry. One request waits at a time. A second one in the meantime
  // is dropped, because the first already dooms the transaction.
  logic       ecc_valid_q;
  thread_t    ecc_thread_q;
  line_addr_t ecc_line_q;
  logic       ecc_found;

  assign ecc_found = merge_live && merge_uncorrectable && entries_q[merge_index_q].tracked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid_q <= 1'b0;
    end else if (ecc_valid_q) begin
      if (ecc_abort_taken_i) begin
        ecc_valid_q <= 1'b0;
      end
    end else if (ecc_found) begin
      ecc_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!ecc_valid_q && ecc_found) begin
      ecc_thread_q <= entries_q[merge_index_q].thread;
      ecc_line_q   <= entries_q[merge_index_q].line;
    end
  end

  assign ecc_abort_valid_o  = ecc_valid_q;
  assign ecc_abort_thread_o = ecc_thread_q;
  assign ecc_abort_line_o   = ecc_line_q;

  // ===========================================================================
  // Entry update
  // ===========================================================================

  entry_mask_t release_mask;
  entry_mask_t combined;

  // A written entry is released one cycle after its grant, because the data
  // unit may put the write off by a cycle when a load takes the bank. A store
  // that combines into it in either cycle keeps it valid for a second write.
  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      combined[i] = push_valid_i && push_combine[i];
    end
    release_mask = dropped | (written_q & ~combined);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      waiting_q <= '0;
      merged_q  <= '0;
      reading_q <= '0;
      written_q <= '0;
      for (int unsigned i = 0; i < Entries; i++) begin
        older_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Entries; i++) begin
        if (release_mask[i]) begin
          valid_q[i]   <= 1'b0;
          waiting_q[i] <= 1'b0;
          reading_q[i] <= 1'b0;
          written_q[i] <= 1'b0;
        end else if (alloc[i]) begin
          valid_q[i]   <= 1'b1;
          waiting_q[i] <= push_waiting;
          merged_q[i]  <= push_i.mask == 8'hFF;
          reading_q[i] <= 1'b0;
          written_q[i] <= 1'b0;
          older_q[i]   <= push_match & ~release_mask;
        end else begin
          waiting_q[i] <= waiting[i];
          written_q[i] <= write_done && write_issue_q[i] && !combined[i];
          if (read_done && read_issue_q[i]) begin
            reading_q[i] <= 1'b1;
          end
          if (merge_live && merge_index_q == index_t'(i)) begin
            merged_q[i]  <= 1'b1;
            reading_q[i] <= 1'b0;
          end
          if (push_valid_i && push_combine[i] && push_i.mask == 8'hFF) begin
            merged_q[i] <= 1'b1;
          end
        end
        // Released entries leave every waiting list
        for (int unsigned j = 0; j < Entries; j++) begin
          if (release_mask[j] && !alloc[i]) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // Entry data with its check bits
  word_t data_next  [Entries];
  logic  poison_next[Entries];

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      data_next[i]   = entries_q[i].data;
      poison_next[i] = entries_q[i].poison;
      if (alloc[i]) begin
        data_next[i]   = push_i.data;
        poison_next[i] = 1'b0;
      end else begin
        for (int unsigned b = 0; b < 8; b++) begin
          if (push_valid_i && push_combine[i] && push_i.mask[b]) begin
            data_next[i][8*b+:8] = push_i.data[8*b+:8];
          end else if (merge_live && merge_index_q == index_t'(i) && !entries_q[i].mask[b]) begin
            data_next[i][8*b+:8] = merge_word[8*b+:8];
          end
        end
        // A partial store keeps a poisoned or uncorrectable word poisoned,
        // and a full store replaces it with good data.
        if (push_valid_i && push_combine[i] && push_i.mask == 8'hFF) begin
          poison_next[i] = 1'b0;
        end else if (merge_live && merge_index_q == index_t'(i)
                     && (merge_poison || merge_uncorrectable)
                     && (entries_q[i].mask | (push_combine[i] ? push_i.mask : 8'h00)) != 8'hFF) begin
          poison_next[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Entries; i++) begin
      entries_q[i].data <= data_next[i];
      entries_q[i].poison <= poison_next[i];
      check_q[i] <= stv_secded_pkg::check_bits(
          data_next[i]
      ) ^ (poison_next[i] ? stv_secded_pkg::PoisonSyndrome : '0);
      if (alloc[i]) begin
        entries_q[i].line    <= push_i.line;
        entries_q[i].set     <= push_i.set;
        entries_q[i].way     <= push_i.way;
        entries_q[i].word    <= push_i.word;
        entries_q[i].mask    <= push_i.mask;
        entries_q[i].owners  <= Threads'(1) << push_i.thread;
        entries_q[i].thread  <= push_i.thread;
        entries_q[i].tracked <= push_i.tracked;
      end else if (push_valid_i && push_combine[i]) begin
        entries_q[i].mask   <= entries_q[i].mask | push_i.mask;
        entries_q[i].owners <= entries_q[i].owners | (Threads'(1) << push_i.thread);
      end
    end
  end

  // ===========================================================================
  // Forwarding
  // ===========================================================================

  // The answer is an OR over the matching entries. With several matches it
  // is a mix of them, which the load pipes never use because hit is low.
  sdb_query_t [3:0] queries;
  forward_t   [3:0] answers;

  assign queries = {early_query_i, query_i};
  assign forward_o = answers[1:0];
  assign early_forward_o = answers[3:2];

  for (genvar q = 0; q < 4; q++) begin : gen_forward
    entry_mask_t match;
    logic        several;
    logic        owner;
    logic        poison;
    byte_mask_t  mask;
    word_t       data;

    always_comb begin
      for (int unsigned i = 0; i < Entries; i++) begin
        match[i] = valid_q[i] &&
            same_word(entries_q[i], queries[q].set, queries[q].way, queries[q].word) &&
            (!entries_q[i].tracked || entries_q[i].thread == queries[q].thread) &&
            |(entries_q[i].mask & queries[q].bytes);
      end
    end

    always_comb begin
      several = 1'b0;
      owner   = 1'b0;
      poison  = 1'b0;
      mask    = '0;
      data    = '0;
      for (int unsigned i = 0; i < Entries; i++) begin
        for (int unsigned j = i + 1; j < Entries; j++) begin
          several = several | (match[i] & match[j]);
        end
        if (match[i]) begin
          owner  = owner | entries_q[i].owners[queries[q].thread];
          poison = poison | entries_q[i].poison;
          mask   = mask | entries_q[i].mask;
          data   = data | entries_q[i].data;
        end
      end
    end

    assign answers[q].hit = match != '0 && !several;
    assign answers[q].multiple = several;
    assign answers[q].own_partial = match != '0 && !several && owner
                                      && (queries[q].bytes & ~mask) != '0;
    assign answers[q].poison = poison;
    assign answers[q].mask = mask;
    assign answers[q].data = data;
  end

  // ===========================================================================
  // Slots and thread status
  // ===========================================================================

  for (genvar i = 0; i < Entries; i++) begin : gen_slot
    assign slot_o[i].valid = valid_q[i];
    assign slot_o[i].waiting = waiting_q[i];
    assign slot_o[i].set = entries_q[i].set;
    assign slot_o[i].way = entries_q[i].way;
  end

  always_comb begin
    thread_pending_o = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (valid_q[i]) begin
        thread_pending_o = thread_pending_o | entries_q[i].owners;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> push_combine != '0 || ready_o);

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc & valid_q) == '0);

  a_combine_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(push_combine));

  a_read_write_banks_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && rd_grant_i && wr_valid_o && wr_grant_i |-> rd_bank_o != wr_bank_o);

  a_write_not_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> !waiting_q[write_index]);

  // Waiting entries are tracked stores of one thread
  a_waiting_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i && push_i.waiting |-> push_i.tracked);

  a_write_merged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o |-> merged_q[write_index] && valid_q[write_index]);

  a_issue_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      read_issue_q
  ) && $onehot0(
      write_issue_q
  ));

  a_issue_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (read_issue_q & ~valid_q) == '0 && (write_issue_q & ~valid_q) == '0);

  // A refused request is held with its bank and row until granted
  a_read_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_grant_i && read_base[read_index]
      |=> rd_valid_o && $stable(
      rd_bank_o
  ) && $stable(
      rd_row_o
  ));

  a_write_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_grant_i && !dropped[write_index]
      |=> wr_valid_o && $stable(
      wr_bank_o
  ) && $stable(
      wr_row_o
  ));

  // A read word only comes back for a granted read
  logic read_outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_outstanding_q <= 1'b0;
    end else if (read_done) begin
      read_outstanding_q <= 1'b1;
    end else if (merge_valid) begin
      read_outstanding_q <= 1'b0;
    end
  end

  a_merge_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_valid |-> read_outstanding_q);

  a_read_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_done |-> !read_outstanding_q || merge_valid);

  // Two entries of one word never drain out of age order
  a_write_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o |-> (older_q[write_index] & valid_q) == '0);

  // The stored check bits match the entry being written
  check_t write_check;

  assign write_check = stv_secded_pkg::check_bits(
      entries_q[write_index].data
  ) ^ (entries_q[write_index].poison ? stv_secded_pkg::PoisonSyndrome : '0);

  a_write_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o |-> check_q[write_index] == write_check);

  a_merge_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_live && merge_corrected |-> merge_nonzero);

  a_rd_stable_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_valid |-> !$isunknown(
      rd_code_i
  ) || !merge_live);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
