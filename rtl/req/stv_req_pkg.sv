// =============================================================================
// stv_req_pkg.sv : Types shared by the load and store pipes
// =============================================================================

package stv_req_pkg;

  import stv_pkg::*;

  localparam int unsigned WordIndexBits = 3;
  localparam int unsigned WordAddrBits = PaddrBits - 3;

  typedef logic [WordIndexBits-1:0] word_index_t;
  typedef logic [WordAddrBits-1:0] word_addr_t;
  typedef logic [7:0] byte_mask_t;

  // ===========================================================================
  // Cross-pipe probes
  // ===========================================================================

  // A load in T+1 or T+2. read_set is the R bit that the load has set (T+2).
  // In T+1 it repeats tracked, because the R bit is known only from the tag
  // answer of that cycle. fresh marks a T+1 load accepted from the core in
  // the previous cycle, neither held nor woken.
  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    thread_t    thread;
    logic       tracked;
    logic       read_set;
    logic       fresh;
  } load_probe_t;

  // The store in S2. perform is high when it enters the store data buffer
  // and sends SET_WRITE in this cycle.
  typedef struct packed {
    logic       valid;
    logic       perform;
    line_addr_t addr;
    thread_t    thread;
    logic       tracked;
  } store_probe_t;

  // ===========================================================================
  // Store queue
  // ===========================================================================

  typedef struct packed {
    paddr_t     addr;
    word_t      data;
    byte_mask_t mask;
    logic       tracked;
    seq_t       seq;
  } store_entry_t;

  // Events that can end the cause of a parked store
  localparam int unsigned WakeMshr = 0;
  localparam int unsigned WakeSnoop = 1;
  localparam int unsigned WakeAbort = 2;
  localparam int unsigned WakeRelease = 3;
  localparam int unsigned WakeSources = 4;

  typedef logic [WakeSources-1:0] wake_set_t;

  // Not yet performed stores of one thread
  typedef struct packed {
    logic       valid;
    word_addr_t addr;
    byte_mask_t mask;
    word_t      data;
  } queue_view_t;

  // ===========================================================================
  // Store data buffer
  // ===========================================================================

  typedef struct packed {
    line_addr_t  line;
    set_t        set;
    way_t        way;
    word_index_t word;
    word_t       data;
    byte_mask_t  mask;
    thread_t     thread;
    logic        tracked;
    logic        waiting;
  } sdb_push_t;

  typedef struct packed {
    logic        valid;
    set_t        set;
    way_t        way;
    word_index_t word;
    thread_t     thread;
    byte_mask_t  bytes;
  } sdb_query_t;

  // Forwarding answer for one load. hit is a single matching entry, and
  // mask and data are its bytes. own_partial marks an entry of the load's
  // thread that covers only part of the load.
  typedef struct packed {
    logic       hit;
    logic       multiple;
    logic       own_partial;
    logic       poison;
    byte_mask_t mask;
    word_t      data;
  } forward_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // The helpers take a whole address or state and read a few of its bits
  // verilator lint_off UNUSEDSIGNAL

  function automatic byte_mask_t load_bytes(paddr_t addr, access_size_e size);
    byte_mask_t mask;
    unique case (size)
      SIZE_1:  mask = 8'h01;
      SIZE_2:  mask = 8'h03;
      SIZE_4:  mask = 8'h0F;
      default: mask = 8'hFF;
    endcase
    return mask << addr[2:0];
  endfunction

  // Shift the named bytes down and zero the rest
  function automatic word_t align_load(word_t data, paddr_t addr, access_size_e size);
    word_t shifted;
    shifted = data >> {addr[2:0], 3'b000};
    unique case (size)
      SIZE_1:  return {56'b0, shifted[7:0]};
      SIZE_2:  return {48'b0, shifted[15:0]};
      SIZE_4:  return {32'b0, shifted[31:0]};
      default: return shifted;
    endcase
  endfunction

  // Bytes of a store entry over a word read from the bank
  function automatic word_t merge_bytes(word_t base, word_t data, byte_mask_t mask);
    word_t merged;
    for (int unsigned b = 0; b < 8; b++) begin
      merged[8*b+:8] = mask[b] ? data[8*b+:8] : base[8*b+:8];
    end
    return merged;
  endfunction

  function automatic line_addr_t line_of(paddr_t addr);
    return addr[PaddrBits-1:OffsetBits];
  endfunction

  function automatic word_addr_t word_of(paddr_t addr);
    return addr[PaddrBits-1:3];
  endfunction

  // A transaction is live while its thread runs it and has not aborted
  function automatic logic seq_live(thread_state_t state, seq_t seq);
    return state.active && !state.doomed && state.seq == seq;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
