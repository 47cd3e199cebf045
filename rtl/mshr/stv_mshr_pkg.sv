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

  // Install context states
  typedef enum logic [3:0] {
    I_IDLE       = 4'd0,
    I_VWAIT      = 4'd1,
    I_VREQ       = 4'd2,
    I_VRSP       = 4'd3,
    I_SETTLE     = 4'd4,
    I_READ       = 4'd5,
    I_READ_WAIT  = 4'd6,
    I_WB_ALLOC   = 4'd7,
    I_WRITE      = 4'd8,
    I_WRITE_WAIT = 4'd9,
    I_COMMIT     = 4'd10,
    I_SET_WRITE  = 4'd11,
    I_UPGRADE    = 4'd12,
    I_DECIDE     = 4'd13,
    I_FILL       = 4'd14
  } install_state_e;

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

  // A line write without its data, which stv_mshr adds from the fill buffer
  typedef struct packed {
    set_t       set;
    way_t       way;
    line_addr_t addr;
    line_mask_t poison;
  } line_write_head_t;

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

  // Invalidate of a line on any update port
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic line_dropped(line_addr_t addr, logic [UpdatePorts-1:0] valid,
                                        line_update_t [UpdatePorts-1:0] update);
    logic hit;
    hit = 1'b0;
    for (int unsigned port = 0; port < UpdatePorts; port++) begin
      hit |= valid[port] && update[port].kind == UPD_INVALIDATE && update[port].addr == addr;
    end
    return hit;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
