// One-port RAM in flops or tiled ASAP7 macros, one-cycle read latency.
module eu_ram_sp
  import eu_ram_shape_pkg::*;
#(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 32,
    parameter  bit          UseMacro  = (Depth * Width > 1024),
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Every access reads, so a write returns the old word at its address.
  // rdata_o holds while ce_i is low. An address at or past Depth is not
  // checked and must not be used.

  // Arrays past 1,024 bits use macros by default, because a flop bit with its write
  // enable and read mux takes about five times the area of a register file bit.

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end
        rdata_o <= mem[addr_i];
      end
    end

  end else begin : g_macros
    localparam int unsigned Shape = best_shape(ShapeSram, Depth, Width);
    localparam int unsigned MacroDepth = shape_depth(ShapeSram, Shape);
    localparam int unsigned MacroWidth = shape_width(ShapeSram, Shape);
    localparam int unsigned MacroAddr = $clog2(MacroDepth);
    localparam int unsigned DepthTiles = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned SelectWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;
    localparam int unsigned PadWidth = WidthTiles * MacroWidth;

    logic [   PadWidth-1:0]               wdata_pad;
    logic [ DepthTiles-1:0][PadWidth-1:0] tile_rdata;
    logic [SelectWidth-1:0]               tile_sel;
    logic [SelectWidth-1:0]               tile_sel_q;  // tile of the last access
    logic [  MacroAddr-1:0]               tile_addr;

    assign wdata_pad = PadWidth'(wdata_i);
    assign tile_addr = MacroAddr'(addr_i);
    if (DepthTiles > 1) begin : g_sel
      assign tile_sel = addr_i[AddrWidth-1:MacroAddr];
    end else begin : g_one
      assign tile_sel = '0;
    end

    // TILES
    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      for (genvar col = 0; col < WidthTiles; col++) begin : g_col
        eu_ram_sp_macro #(
            .MacroDepth(MacroDepth),
            .MacroWidth(MacroWidth)
        ) u_tile (
            .clk_i  (clk_i),
            .ce_i   (ce_i && (tile_sel == SelectWidth'(row))),
            .we_i   (we_i),
            .addr_i (tile_addr),
            .wdata_i(wdata_pad[col*MacroWidth+:MacroWidth]),
            .rdata_o(tile_rdata[row][col*MacroWidth+:MacroWidth])
        );
      end
    end

    // READ MUX
    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        tile_sel_q <= tile_sel;
      end
    end

    assign rdata_o = tile_rdata[tile_sel_q][Width-1:0];

    // TILING CHECK
    if (Shape >= num_shapes(
            ShapeSram
        ) || DepthTiles * MacroDepth < Depth ||
            WidthTiles * MacroWidth < Width) begin : g_bad_tiling
      $error("eu_ram_sp tiling does not cover %0d words of %0d bits", Depth, Width);
    end
  end

  // ASSERTIONS
  // The wrapper has no reset, so a control counts as out of reset once it was known on an edge.
  // Address checks start at the second edge, because at the first one a client's flops may
  // still hold their random start state while the reset takes hold.
`ifndef SYNTHESIS
  enable_known :
  assert property (@(posedge clk_i) !$isunknown($past(ce_i)) |-> !$isunknown(ce_i))
  else $error("eu_ram_sp enable is X");
  access_known :
  assert property (@(posedge clk_i) 1'b1 ##1 ce_i |-> !$isunknown({we_i, addr_i}))
  else $error("eu_ram_sp write enable or address is X");
  address_in_range :
  assert property (@(posedge clk_i) 1'b1 ##1 ce_i |-> 32'(addr_i) < Depth)
  else $error("eu_ram_sp address %0d at or past depth %0d", addr_i, Depth);
  if (UseMacro) begin : g_tile_checks
    tile_in_range :
    assert property (@(posedge clk_i) 1'b1 ##1 ce_i
        |-> 32'(g_macros.tile_sel) < g_macros.DepthTiles)
    else $error("eu_ram_sp access selects no tile");
  end
`endif

endmodule
