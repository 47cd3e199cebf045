// =============================================================================
// stv_ram_1rw.sv : one-port RAM wrapper with ASAP7 macro tiling
// =============================================================================

module stv_ram_1rw #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 72
) (
    input  logic                     clk_i,
    // Not used by the behavioural model
    // verilator lint_off UNUSEDSIGNAL
    input  logic                     rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned TileDepth = 32;
  localparam bit Shallow = Depth <= TileDepth;
  localparam bit Shape512x72 = Depth == 512 && Width == 72;

  // Shapes without a tiling are refused in simulation as well, so that a new
  // array is caught long before synthesis.
  if (!(Shallow || Shape512x72)) begin : gen_shape_error
    $error("stv_ram_1rw: no ASAP7 macro tiling for %0dx%0d", Depth, Width);
  end

`ifdef STV_ASAP7
  localparam bit UseMacros = 1'b1;
`else
  localparam bit UseMacros = 1'b0;
`endif

  logic read;

  assign read = req_i && !we_i;

  if (!UseMacros) begin : gen_model

    // ========================================================================
    // Behavioural model
    // ========================================================================

    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        memory[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        rdata_o <= memory[addr_i];
      end
    end

  end else begin : gen_macros

`ifdef STV_ASAP7

    // ========================================================================
    // ASAP7 macros
    // ========================================================================

    localparam int unsigned AddrBits = $clog2(Depth);

    // The macros drive undefined data after a write or an idle cycle, so the
    // wrapper keeps its own copy of the last word read. The copy and the half
    // select have no reset because they only carry data read after reset.
    logic             read_q;
    logic [Width-1:0] macro_rdata;
    logic [Width-1:0] hold_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= read;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = read_q ? macro_rdata : hold_q;

    if (Shape512x72) begin : gen_512x72

      // Two 256x64 deep for bits 63:0, one 512x8 for bits 71:64
      localparam int unsigned LowWidth = 64;
      localparam int unsigned HalfAddrBits = 8;

      logic                    half_select_q;
      logic [    LowWidth-1:0] low_rdata     [2];
      logic [Width-1:LowWidth] high_rdata;

      always_ff @(posedge clk_i) begin
        if (read) begin
          half_select_q <= addr_i[AddrBits-1];
        end
      end

      for (genvar half = 0; half < 2; half++) begin : gen_low
        fakeram_256x64 u_low (
            .clk    (clk_i),
            .ce_in  (req_i && (addr_i[AddrBits-1] == 1'(half))),
            .we_in  (we_i),
            .addr_in(addr_i[HalfAddrBits-1:0]),
            .wd_in  (wdata_i[LowWidth-1:0]),
            .rd_out (low_rdata[half])
        );
      end

      fakeram_512x8 u_high (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[Width-1:LowWidth]),
          .rd_out (high_rdata)
      );

      assign macro_rdata = {high_rdata, low_rdata[half_select_q]};

    end else begin : gen_32xn

      // 32x46 tiles side by side. Shallower arrays leave the top rows unused
      // and the last tile pads its unused bits.
      localparam int unsigned TileWidth = 46;
      localparam int unsigned TileAddrBits = $clog2(TileDepth);
      localparam int unsigned Tiles = (Width + TileWidth - 1) / TileWidth;
      localparam int unsigned PaddedWidth = TileWidth * Tiles;

      logic [TileAddrBits-1:0] tile_addr;
      logic [ PaddedWidth-1:0] padded_wdata;
      // The padding bits of the last tile are never read.
      // verilator lint_off UNUSEDSIGNAL
      logic [ PaddedWidth-1:0] padded_rdata;
      // verilator lint_on UNUSEDSIGNAL

      assign tile_addr    = TileAddrBits'(addr_i);
      assign padded_wdata = PaddedWidth'(wdata_i);

      for (genvar tile = 0; tile < Tiles; tile++) begin : gen_tile
        fakeram_32x46 u_tile (
            .clk    (clk_i),
            .ce_in  (req_i),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (padded_wdata[tile*TileWidth+:TileWidth]),
            .rd_out (padded_rdata[tile*TileWidth+:TileWidth])
        );
      end

      assign macro_rdata = padded_rdata[Width-1:0];

    end

`endif

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge clk_i) req_i |-> int'(addr_i) < Depth);
`endif

endmodule
