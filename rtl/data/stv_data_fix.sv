// =============================================================================
// stv_data_fix.sv : Load word check and correction stage
// =============================================================================

module stv_data_fix
  import stv_pkg::*;
  import stv_secded_pkg::check_bits;
#(
    parameter stv_cfg_t Cfg = StvDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Bank read of one load port, T+1
    input logic                       bank_valid_i,
    input logic   [     BankBits-1:0] bank_i,
    input logic   [row_bits(Cfg)-1:0] row_i,
    input logic                       dirty_i,
    // Only the word address goes to the error log
    // verilator lint_off UNUSEDSIGNAL
    input paddr_t                     addr_i,
    // verilator lint_on UNUSEDSIGNAL

    // Bank read data and the writes of this cycle
    input code_t [Banks-1:0]                    bank_rdata_i,
    input logic  [Banks-1:0]                    bank_we_i,
    input logic  [Banks-1:0][row_bits(Cfg)-1:0] bank_row_i,

    // T+2 drop of a replayed read, word and syndrome flag
    input  logic  drop_i,
    output code_t code_o,
    output logic  syndrome_nz_o,

    // T+3 corrected word and the late dirty flag of its line
    output logic  fix_valid_o,
    output word_t fix_data_o,
    output logic  fix_corrected_o,
    output logic  fix_uncorrectable_o,
    output logic  fix_poison_o,
    input  logic  dirty_late_i,

    // Write-back of the corrected or poisoned word
    output logic                      wb_valid_o,
    output logic  [     BankBits-1:0] wb_bank_o,
    output logic  [row_bits(Cfg)-1:0] wb_row_o,
    output code_t                     wb_code_o,
    input  logic                      wb_grant_i,

    // Error event
    output logic       event_valid_o,
    output err_event_t event_o
);

  localparam int unsigned RowBits = row_bits(Cfg);

  typedef logic [RowBits-1:0] row_t;

  function automatic logic written(logic [Banks-1:0] we, logic [Banks-1:0][RowBits-1:0] rows,
                                   logic [BankBits-1:0] bank, row_t row);
    return we[bank] && rows[bank] == row;
  endfunction

  // ===========================================================================
  // T+2: read data and syndrome flag
  // ===========================================================================

  logic                  a_valid_q;
  logic  [ BankBits-1:0] a_bank_q;
  row_t                  a_row_q;
  logic                  a_dirty_q;
  logic  [PaddrBits-1:3] a_addr_q;
  code_t                 a_code;
  logic  [          7:0] a_syndrome;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= bank_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bank_valid_i) begin
      a_bank_q  <= bank_i;
      a_row_q   <= row_i;
      a_dirty_q <= dirty_i;
      a_addr_q  <= addr_i[PaddrBits-1:3];
    end
  end

  // Only the non-zero flag of the syndrome is on the load path
  assign a_code = bank_rdata_i[a_bank_q];
  assign a_syndrome = check_bits(a_code[WordBits-1:0]) ^ a_code[CodeBits-1:WordBits];
  assign code_o = a_code;
  assign syndrome_nz_o = |a_syndrome;

  // ===========================================================================
  // T+3: corrected word
  // ===========================================================================

  // The word is corrected in T+2 behind the syndrome and registered, so
  // that the T+3 outputs leave from flops.
  word_t                 a_data;
  logic                  a_corrected;
  logic                  a_uncorrectable;
  logic                  a_poison;
  logic                  b_valid_q;
  logic   [BankBits-1:0] b_bank_q;
  row_t                  b_row_q;
  logic                  b_dirty_q;
  paddr_t                b_addr_q;
  logic                  b_cancel_q;
  logic   [         7:0] b_syndrome_q;
  word_t                 b_data_q;
  logic                  b_corrected_q;
  logic                  b_uncorrectable_q;
  logic                  b_poison_q;

  stv_data_correct u_correct (
      .syndrome_i     (a_syndrome),
      .data_i         (a_code[WordBits-1:0]),
      .data_o         (a_data),
      .corrected_o    (a_corrected),
      .uncorrectable_o(a_uncorrectable),
      .poison_o       (a_poison)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q && syndrome_nz_o && !drop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_bank_q <= a_bank_q;
      b_row_q <= a_row_q;
      b_dirty_q <= a_dirty_q;
      b_addr_q <= {a_addr_q, 3'b000};
      b_syndrome_q <= a_syndrome;
      b_cancel_q <= written(bank_we_i, bank_row_i, a_bank_q, a_row_q);
      b_data_q <= a_data;
      b_corrected_q <= a_corrected;
      b_uncorrectable_q <= a_uncorrectable;
      b_poison_q <= a_poison;
    end
  end

  assign fix_valid_o = b_valid_q;
  assign fix_data_o = b_data_q;
  assign fix_corrected_o = b_valid_q && b_corrected_q;
  assign fix_uncorrectable_o = b_valid_q && b_uncorrectable_q;
  assign fix_poison_o = b_valid_q && b_poison_q;

  // ===========================================================================
  // T+4: corrected word held for its write-back
  // ===========================================================================

  // A corrected word goes back re-encoded, and an uncorrectable word of a
  // dirty line goes back poisoned. A line made dirty by a store after the
  // load's lookup is flagged by the load pipe in T+3. The word is registered
  // here and encoded in the next cycle. Any other write to its bank row from
  // the read to the slot's own write cancels it, this added cycle included.
  logic                 repair;
  logic                 c_valid_q;
  logic  [BankBits-1:0] c_bank_q;
  row_t                 c_row_q;
  word_t                c_data_q;
  logic                 c_poison_q;
  logic                 c_cancel;

  assign repair = b_valid_q && (b_corrected_q
                                || (b_uncorrectable_q && (b_dirty_q || dirty_late_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= repair && !b_cancel_q && !written(bank_we_i, bank_row_i, b_bank_q, b_row_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (repair) begin
      c_bank_q   <= b_bank_q;
      c_row_q    <= b_row_q;
      c_data_q   <= b_data_q;
      c_poison_q <= b_uncorrectable_q;
    end
  end

  assign c_cancel = written(bank_we_i, bank_row_i, c_bank_q, c_row_q);

  // ===========================================================================
  // Write-back slot
  // ===========================================================================

  logic  slot_valid_q;
  code_t repair_code;

  stv_secded_enc u_enc (
      .data_i  (c_data_q),
      .poison_i(c_poison_q),
      .code_o  (repair_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
    end else if (slot_valid_q) begin
      if (wb_grant_i || written(bank_we_i, bank_row_i, wb_bank_o, wb_row_o)) begin
        slot_valid_q <= 1'b0;
      end
    end else if (c_valid_q && !c_cancel) begin
      slot_valid_q <= 1'b1;
    end
  end

  // The slot contents load without the cancel check, which comes late from
  // the bank ports. A cancelled word is never marked valid.
  always_ff @(posedge clk_i) begin
    if (!slot_valid_q && c_valid_q) begin
      wb_bank_o <= c_bank_q;
      wb_row_o  <= c_row_q;
      wb_code_o <= repair_code;
    end
  end

  assign wb_valid_o = slot_valid_q;

  // ===========================================================================
  // Error event
  // ===========================================================================

  assign event_valid_o = b_valid_q && (b_corrected_q || b_uncorrectable_q);
  always_comb begin
    event_o = '0;
    event_o.cls = b_corrected_q ? ERR_DATA_CE : ERR_DATA_UE;
    event_o.unit = UNIT_DATA;
    event_o.addr_valid = 1'b1;
    event_o.addr = b_addr_q;
    event_o.syndrome = b_syndrome_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions sample rst_ni as a condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  // The correction behind the syndrome matches the full decoder
  word_t ref_data;
  logic  ref_nonzero;
  logic  ref_corrected;
  logic  ref_uncorrectable;
  logic  ref_poison;

  stv_secded_dec u_ref_dec (
      .code_i            (a_code),
      .data_o            (ref_data),
      .syndrome_nonzero_o(ref_nonzero),
      .corrected_o       (ref_corrected),
      .uncorrectable_o   (ref_uncorrectable),
      .poison_o          (ref_poison)
  );

  a_fix_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && syndrome_nz_o |-> ref_nonzero && a_data == ref_data
      && a_corrected == ref_corrected && a_uncorrectable == ref_uncorrectable
      && a_poison == ref_poison);

  // A write-back never reaches the slot past a write to its row
  a_slot_not_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !slot_valid_q && c_valid_q && c_cancel |=> !slot_valid_q);

  a_slot_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_o |-> !$isunknown(wb_code_o));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
