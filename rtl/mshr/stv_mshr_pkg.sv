// =============================================================================
// stv_mshr_pkg.sv : Types shared inside the miss unit
// =============================================================================

package stv_mshr_pkg;

  import stv_pkg::*;

  // Fill and install buffer slots, at most 32
  localparam int unsigned SlotBits = 5;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [OffsetBits-1:0] offset_t;

  // A load waiting for a line
  typedef struct packed {
    logic         port;
    thread_t      thread;
    load_id_t     id;
    offset_t      offset;
    access_size_e size;
    logic         tracked;
    seq_t         seq;
  } target_t;

  typedef enum logic [1:0] {
    INSTALL_FILL    = 2'd0,
    INSTALL_VB      = 2'd1,
    INSTALL_UPGRADE = 2'd2,
    INSTALL_DROP    = 2'd3
  } install_kind_e;

  // A completed miss handed from its MSHR to the install buffer
  typedef struct packed {
    install_kind_e kind;
    line_addr_t    addr;
    slot_t         slot;
    fab_id_t       id;
    logic          gen;
    logic          excl;
    logic          store;
    logic          keep;
    logic          lost;
    logic          error;
    way_t          way;
    thread_t       owner;
    logic          owner_write;
  } install_t;

  // The miss kind bits do not belong to a target
  // verilator lint_off UNUSEDSIGNAL
  function automatic target_t miss_target(miss_req_t miss);
    target_t target;
    target.port    = miss.port == PORT_LD1;
    target.thread  = miss.thread;
    target.id      = miss.id;
    target.offset  = miss.addr[OffsetBits-1:0];
    target.size    = miss.size;
    target.tracked = miss.tracked;
    target.seq     = miss.seq;
    return target;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  function automatic line_addr_t line_of(paddr_t addr);
    return addr[PaddrBits-1:OffsetBits];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
