// =============================================================================
// stv_ram_1r1w.sv : one-read one-write RAM wrapper with bit mask
// =============================================================================

module stv_ram_1r1w #(
    parameter int unsigned Depth         = 128,
    parameter int unsigned Width         = 264,
    // Write enable and address one cycle ahead, held in flops of each tile
    parameter bit          TileWriteRegs = 1'b0,
    // Last word read kept on the output after an idle read cycle. Without it
    // the macro output is passed on as it is, and the reader keeps the copy.
    // The behavioural model always keeps it.
    // verilator lint_off UNUSEDPARAM
    parameter bit          HoldRead      = 1'b1
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                     clk_i,
    // Not used by the behavioural model without tile write flops
    // verilator lint_off UNUSEDSIGNAL
    input  logic                     rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     rd_en_i,
    input  logic [$clog2(Depth)-1:0] rd_addr_i,
    output logic [        Width-1:0] rd_data_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(Depth)-1:0] wr_addr_i,
    input  logic [        Width-1:0] wr_data_i,
    input  logic [        Width-1:0] wr_mask_i
);

  localparam int unsigned TileDepth = 32;
  localparam bit Shallow = Depth <= TileDepth;
  localparam bit Shape128x264 = Depth == 128 && Width == 264;

  // Shapes without a tiling are refused in simulation as well, so that a new
  // array is caught long before synthesis.
  if (!(Shallow || Shape128x264)) begin : gen_shape_error
    $error("stv_ram_1r1w: no ASAP7 macro tiling for %0dx%0d", Depth, Width);
  end

`ifdef STV_ASAP7
  localparam bit UseMacros = 1'b1;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : gen_model

    // ========================================================================
    // Behavioural model
    // ========================================================================

    logic [        Width-1:0] memory        [Depth];
    logic                     model_wr_en;
    logic [$clog2(Depth)-1:0] model_wr_addr;

    // The registered enable is reset, because its power-up value could
    // otherwise write a row at the first clock edge in reset. The tile flops
    // below are reset for the same reason.
    if (TileWriteRegs) begin : gen_write_regs
      logic                     wr_en_q;
      logic [$clog2(Depth)-1:0] wr_addr_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wr_en_q   <= 1'b0;
          wr_addr_q <= '0;
        end else begin
          wr_en_q   <= wr_en_i;
          wr_addr_q <= wr_addr_i;
        end
      end

      assign model_wr_en   = wr_en_q;
      assign model_wr_addr = wr_addr_q;
    end else begin : gen_write_direct
      assign model_wr_en   = wr_en_i;
      assign model_wr_addr = wr_addr_i;
    end

    // Read before write on one address
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= memory[rd_addr_i];
      end
      if (model_wr_en) begin
        memory[model_wr_addr] <= (memory[model_wr_addr] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end

  end else begin : gen_macros

`ifdef STV_ASAP7

    // ========================================================================
    // ASAP7 register-file macros
    // ========================================================================

    // 128x264 uses 128x64 tiles and the shallow shapes 32x46 tiles, with the
    // top rows unused below 32 entries. The macros are taken to read before
    // they write when one address meets in a cycle.
    localparam bit Tall = Shape128x264;
    localparam int unsigned MacroDepth = Tall ? 128 : TileDepth;
    localparam int unsigned SliceWidth = Tall ? 64 : 46;
    localparam int unsigned Slices = (Width + SliceWidth - 1) / SliceWidth;
    localparam int unsigned PaddedWidth = SliceWidth * Slices;
    localparam int unsigned MacroAddrBits = $clog2(MacroDepth);

    logic [       Slices-1:0] slice_wr_en;
    logic [MacroAddrBits-1:0] slice_wr_addr [Slices];
    // The padding bits of the last slice are never read.
    // verilator lint_off UNUSEDSIGNAL
    logic [  PaddedWidth-1:0] padded_rdata;
    // verilator lint_on UNUSEDSIGNAL
    logic [  PaddedWidth-1:0] padded_wdata;
    logic [  PaddedWidth-1:0] padded_wmask;
    logic [MacroAddrBits-1:0] macro_rd_addr;
    logic [MacroAddrBits-1:0] macro_wr_addr;

    // Macro outputs are undefined after an idle read cycle, so the wrapper
    // keeps its own copy of the last word read. The copy has no reset because
    // it is undefined before the first read.
    if (HoldRead) begin : gen_hold
      logic             read_q;
      logic [Width-1:0] hold_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_q <= 1'b0;
        end else begin
          read_q <= rd_en_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (read_q) begin
          hold_q <= padded_rdata[Width-1:0];
        end
      end

      assign rd_data_o = read_q ? padded_rdata[Width-1:0] : hold_q;
    end else begin : gen_raw
      assign rd_data_o = padded_rdata[Width-1:0];
    end

    assign padded_wdata  = PaddedWidth'(wr_data_i);
    assign padded_wmask  = PaddedWidth'(wr_mask_i);
    assign macro_rd_addr = MacroAddrBits'(rd_addr_i);
    assign macro_wr_addr = MacroAddrBits'(wr_addr_i);

    // Write enable and address per tile. The keep attribute stops synthesis
    // from merging the copies back into one flop.
    for (genvar slice = 0; slice < Slices; slice++) begin : gen_write_port
      if (TileWriteRegs) begin : gen_regs
        logic                     wr_en_q;
        logic [MacroAddrBits-1:0] wr_addr_q;

        (* keep *)
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            wr_en_q   <= 1'b0;
            wr_addr_q <= '0;
          end else begin
            wr_en_q   <= wr_en_i;
            wr_addr_q <= macro_wr_addr;
          end
        end

        assign slice_wr_en[slice]   = wr_en_q;
        assign slice_wr_addr[slice] = wr_addr_q;
      end else begin : gen_direct
        assign slice_wr_en[slice]   = wr_en_i;
        assign slice_wr_addr[slice] = macro_wr_addr;
      end
    end

    for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
      if (Tall) begin : gen_128x64
        fakeregfile_128x64 u_slice (
            .rclk     (clk_i),
            .ren_in   (rd_en_i),
            .raddr_in (macro_rd_addr),
            .rdata_out(padded_rdata[slice*SliceWidth+:SliceWidth]),
            .wclk     (clk_i),
            .wen_in   (slice_wr_en[slice]),
            .waddr_in (slice_wr_addr[slice]),
            .wdata_in (padded_wdata[slice*SliceWidth+:SliceWidth]),
            .wmask_in (padded_wmask[slice*SliceWidth+:SliceWidth])
        );
      end else begin : gen_32x46
        fakeregfile_32x46 u_slice (
            .rclk     (clk_i),
            .ren_in   (rd_en_i),
            .raddr_in (macro_rd_addr),
            .rdata_out(padded_rdata[slice*SliceWidth+:SliceWidth]),
            .wclk     (clk_i),
            .wen_in   (slice_wr_en[slice]),
            .waddr_in (slice_wr_addr[slice]),
            .wdata_in (padded_wdata[slice*SliceWidth+:SliceWidth]),
            .wmask_in (padded_wmask[slice*SliceWidth+:SliceWidth])
        );
      end
    end

`endif

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rd_addr_in_range :
  assert property (@(posedge clk_i) rd_en_i |-> int'(rd_addr_i) < Depth);

  a_wr_addr_in_range :
  assert property (@(posedge clk_i) wr_en_i |-> int'(wr_addr_i) < Depth);

  // Tile write flops idle in reset. The assertion samples rst_ni as a
  // condition, which is not a synchronous reset.
  // verilator lint_off SYNCASYNCNET
  if (TileWriteRegs) begin : gen_reset_assertion
`ifdef STV_ASAP7
    a_no_write_in_reset :
    assert property (@(posedge clk_i) !rst_ni |-> gen_macros.slice_wr_en == '0);
`else
    a_no_write_in_reset :
    assert property (@(posedge clk_i) !rst_ni |-> !gen_model.model_wr_en);
`endif
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
