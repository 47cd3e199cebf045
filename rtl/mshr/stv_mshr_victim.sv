// =============================================================================
// stv_mshr_victim.sv : Victim state, eviction facts and tag errors
// =============================================================================

module stv_mshr_victim
  import stv_pkg::*;
  import stv_mshr_pkg::*;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg,
    localparam int unsigned Installs = Cfg.InstallEntries,
    localparam int unsigned Contexts = Installs + 1,
    localparam int unsigned ContextBits = $clog2(Contexts)
) (
    input logic clk_i,
    input logic rst_ni,

    // Contexts
    input install_state_e [Contexts-1:0] state_i,
    input set_t           [Contexts-1:0] set_i,
    input victim_rsp_t    [Contexts-1:0] victim_i,
    input logic           [Contexts-1:0] wb_done_i,

    // Install buffer entries
    input logic     [Installs-1:0] valid_i,
    input logic     [Installs-1:0] installed_i,
    // Only the line address of a record is read
    // verilator lint_off UNUSEDSIGNAL
    input install_t [Installs-1:0] rec_i,
    // verilator lint_on UNUSEDSIGNAL

    // Victim answer and line changes
    input victim_rsp_t                    victim_rsp_i,
    input line_lock_t                     copy_lock_i,
    input line_lock_t                     copy_wait_i,
    input logic         [UpdatePorts-1:0] update_all_valid_i,
    input line_update_t [UpdatePorts-1:0] update_all_i,
    input flash_t                         flash_i,

    // Victim facts
    output line_state_t [Contexts-1:0]              victim_next_o,
    output logic        [Contexts-1:0]              victim_valid_o,
    output thread_t     [Contexts-1:0]              victim_owner_o,
    output logic        [Contexts-1:0][Threads-1:0] readers_left_o,
    output logic        [Contexts-1:0]              victim_marked_o,
    output logic        [Contexts-1:0]              victim_flush_o,
    output logic        [Contexts-1:0]              need_read_o,
    output logic        [Contexts-1:0]              need_vb_o,
    output logic        [Contexts-1:0]              need_late_wb_o,
    output logic                                    copy_conflict_o,
    output logic                                    fresh_victim_o,

    // Victim line read-out, owned by one context at a time
    input  logic                             hold_busy_i,
    input  logic           [ContextBits-1:0] hold_owner_i,
    input  wb_kind_e       [   Contexts-1:0] wb_kind_i,
    input  logic           [   Contexts-1:0] wb_poison_all_i,
    input  logic                             victim_rsp_valid_i,
    output logic                             line_rd_valid_o,
    output line_read_req_t                   line_rd_o,
    input  logic                             line_rd_rsp_valid_i,
    // The corrected mask is for the data unit's own counters
    // verilator lint_off UNUSEDSIGNAL
    input  line_read_rsp_t                   line_rd_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             wb_alloc_valid_o,
    output wb_alloc_t                        wb_alloc_o,
    output logic                             hold_claim_o,
    output logic           [ContextBits-1:0] hold_claim_index_o,
    output logic                             ecc_abort_o,
    output line_data_t                       hold_data_o,
    output line_mask_t                       hold_poison_o
);

  localparam int unsigned FlushContext = Installs;

  typedef logic [ContextBits-1:0] context_t;

  // ===========================================================================
  // Victim state, followed from its answer until the install
  // ===========================================================================

  // The victim answer shows the line as it was before the answer cycle. Every
  // later change of the way (lookups in flight, snoop actions, flashes) is
  // applied here, so the eviction always acts on the line as it is.
  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      way_t way;
      way              = (state_i[c] == I_VRSP) ? victim_rsp_i.way : victim_i[c].way;
      victim_next_o[c] = (state_i[c] == I_VRSP) ? victim_rsp_i.state : victim_i[c].state;
      for (int unsigned port = 0; port < UpdatePorts; port++) begin
        if (update_all_valid_i[port] && update_all_i[port].set == set_i[c] &&
            update_all_i[port].way == way) begin
          unique case (update_all_i[port].kind)
            UPD_SET_READ: victim_next_o[c].rd = victim_next_o[c].rd | update_all_i[port].rd;
            UPD_SET_WRITE: begin
              victim_next_o[c].dirty = 1'b1;
              victim_next_o[c].wr    = victim_next_o[c].wr | update_all_i[port].wr;
            end
            UPD_CLEAN: victim_next_o[c].dirty = 1'b0;
            UPD_DOWNGRADE: begin
              victim_next_o[c].excl  = 1'b0;
              victim_next_o[c].dirty = 1'b0;
            end
            UPD_INVALIDATE: begin
              victim_next_o[c].valid = 1'b0;
              victim_next_o[c].rd    = '0;
              victim_next_o[c].wr    = '0;
            end
            default: ;
          endcase
        end
      end
      for (int unsigned t = 0; t < Threads; t++) begin
        if (flash_i.rollback[t] && victim_next_o[c].wr[t]) begin
          victim_next_o[c].valid = 1'b0;
        end
        if (flash_i.rollback[t] || flash_i.commit[t]) begin
          victim_next_o[c].rd[t] = 1'b0;
          victim_next_o[c].wr[t] = 1'b0;
        end
      end
    end
  end

  // Victim facts. A written victim goes to the victim buffer, and when its
  // owner commits first it is a dirty line and is written back instead. A line
  // with the error mark of a failed flash leaves poisoned as WB_FULL, clean or
  // shared alike, and never to the victim buffer.
  logic [Contexts-1:0][Threads-1:0] victim_writers;

  always_comb begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      victim_valid_o[c] = victim_i[c].state.valid;
      victim_writers[c] = victim_i[c].state.wr;
      victim_owner_o[c] = victim_writers[c][1];
      readers_left_o[c] = victim_i[c].state.rd & ~(flash_i.commit | flash_i.rollback);
      victim_marked_o[c] = victim_valid_o[c] && victim_i[c].state.error;
      victim_flush_o[c] = victim_valid_o[c] &&
          ((victim_i[c].state.dirty && !(|victim_writers[c])) || victim_marked_o[c]);
      need_read_o[c] = victim_valid_o[c] &&
          (victim_i[c].state.dirty || |victim_writers[c] || victim_flush_o[c]);
      need_vb_o[c] = victim_valid_o[c] && |victim_writers[c] && !victim_marked_o[c];
      need_late_wb_o[c] = victim_flush_o[c] && !wb_done_i[c];
    end
  end

  // ===========================================================================
  // Victim answer checks
  // ===========================================================================

  // A line with a clean copy under way or asked for is not evicted meanwhile
  assign copy_conflict_o = victim_rsp_i.state.valid &&
                         ((copy_lock_i.valid && copy_lock_i.addr == victim_rsp_i.addr) ||
                          (copy_wait_i.valid && copy_wait_i.addr == victim_rsp_i.addr));

  // A line installed by an entry that still wakes its loads is kept, so that
  // the loads find it.
  always_comb begin
    fresh_victim_o = 1'b0;
    for (int unsigned e = 0; e < Installs; e++) begin
      if (valid_i[e] && installed_i[e] && rec_i[e].addr == victim_rsp_i.addr &&
          victim_rsp_i.state.valid) begin
        fresh_victim_o = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Victim line read and writeback
  // ===========================================================================

  logic flush_read;

  assign flush_read = state_i[FlushContext] == I_VRSP && victim_rsp_valid_i && !copy_conflict_o &&
                      !fresh_victim_o && victim_rsp_i.state.valid && victim_rsp_i.state.error;

  // One context at a time reads its victim and keeps the data
  always_comb begin
    hold_claim_o       = 1'b0;
    hold_claim_index_o = '0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (!hold_claim_o && !hold_busy_i &&
          ((state_i[c] == I_DECIDE && need_read_o[c]) || (c == FlushContext && flush_read))) begin
        hold_claim_o       = 1'b1;
        hold_claim_index_o = context_t'(c);
      end
    end
  end

  assign line_rd_valid_o = hold_busy_i && state_i[hold_owner_i] == I_READ;
  always_comb begin
    line_rd_o      = '0;
    line_rd_o.kind = LINE_RD_EVICT;
    line_rd_o.set  = set_i[hold_owner_i];
    line_rd_o.way  = victim_i[hold_owner_i].way;
    line_rd_o.addr = victim_i[hold_owner_i].addr;
  end

  assign ecc_abort_o = hold_busy_i && state_i[hold_owner_i] == I_READ_WAIT && line_rd_rsp_valid_i &&
                     victim_valid_o[hold_owner_i] && !victim_marked_o[hold_owner_i] &&
                     |victim_writers[hold_owner_i] && |line_rd_rsp_i.poison;

  assign wb_alloc_valid_o = hold_busy_i && state_i[hold_owner_i] == I_WB_ALLOC;
  always_comb begin
    wb_alloc_o        = '0;
    wb_alloc_o.kind   = wb_kind_i[hold_owner_i];
    wb_alloc_o.addr   = victim_i[hold_owner_i].addr;
    wb_alloc_o.data   = hold_data_o;
    wb_alloc_o.poison = wb_poison_all_i[hold_owner_i] ? '1 : hold_poison_o;
  end

  always_ff @(posedge clk_i) begin
    if (hold_busy_i && state_i[hold_owner_i] == I_READ_WAIT && line_rd_rsp_valid_i) begin
      hold_data_o   <= line_rd_rsp_i.data;
      hold_poison_o <= line_rd_rsp_i.poison;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  for (genvar c = 0; c < Contexts; c++) begin : gen_check
    a_vb_or_flush :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(need_vb_o[c] && victim_flush_o[c]));
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
