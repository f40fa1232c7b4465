// RAM with one read and one write port, in flops or tiled ASAP7 register files.
module eu_ram_1r1w
  import eu_ram_shape_pkg::*;
#(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 32,
    parameter  bit          UseMacro  = (Depth * Width > 1024),
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  // A read of the address written in the same cycle returns the old word.
  // rdata_o holds while re_i is low. An address at or past Depth is not
  // checked and must not be used.

  // Arrays past 1,024 bits use macros by default, because a flop bit with its write
  // enable and read mux takes about five times the area of a register file bit.

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end

  end else begin : g_macros
    localparam int unsigned Shape = best_shape(ShapeRegfile, Depth, Width);
    localparam int unsigned MacroDepth = shape_depth(ShapeRegfile, Shape);
    localparam int unsigned MacroWidth = shape_width(ShapeRegfile, Shape);
    localparam int unsigned MacroAddr = $clog2(MacroDepth);
    localparam int unsigned DepthTiles = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned SelectWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;
    localparam int unsigned PadWidth = WidthTiles * MacroWidth;

    logic [   PadWidth-1:0]               wdata_pad;
    logic [ DepthTiles-1:0][PadWidth-1:0] tile_rdata;
    logic [SelectWidth-1:0]               write_sel;
    logic [SelectWidth-1:0]               read_sel;
    logic [SelectWidth-1:0]               read_sel_q;  // tile of the last read

    assign wdata_pad = PadWidth'(wdata_i);
    if (DepthTiles > 1) begin : g_sel
      assign write_sel = waddr_i[AddrWidth-1:MacroAddr];
      assign read_sel  = raddr_i[AddrWidth-1:MacroAddr];
    end else begin : g_one
      assign write_sel = '0;
      assign read_sel  = '0;
    end

    // TILES
    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      for (genvar col = 0; col < WidthTiles; col++) begin : g_col
        eu_ram_1r1w_macro #(
            .MacroDepth(MacroDepth),
            .MacroWidth(MacroWidth)
        ) u_tile (
            .clk_i  (clk_i),
            .we_i   (we_i && (write_sel == SelectWidth'(row))),
            .waddr_i(MacroAddr'(waddr_i)),
            .wdata_i(wdata_pad[col*MacroWidth+:MacroWidth]),
            .re_i   (re_i && (read_sel == SelectWidth'(row))),
            .raddr_i(MacroAddr'(raddr_i)),
            .rdata_o(tile_rdata[row][col*MacroWidth+:MacroWidth])
        );
      end
    end

    // READ MUX
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_sel_q <= read_sel;
      end
    end

    assign rdata_o = tile_rdata[read_sel_q][Width-1:0];

    // TILING CHECK
    if (Shape >= num_shapes(
            ShapeRegfile
        ) || DepthTiles * MacroDepth < Depth ||
            WidthTiles * MacroWidth < Width) begin : g_bad_tiling
      $error("eu_ram_1r1w tiling does not cover %0d words of %0d bits", Depth, Width);
    end
  end

  // ASSERTIONS
  // The wrapper has no reset, so a control counts as out of reset once it was known on an edge.
  // Address checks start at the second edge, because at the first one a client's flops may
  // still hold their random start state while the reset takes hold.
`ifndef SYNTHESIS
  write_enable_known :
  assert property (@(posedge clk_i) !$isunknown($past(we_i)) |-> !$isunknown(we_i))
  else $error("eu_ram_1r1w write enable is X");
  read_enable_known :
  assert property (@(posedge clk_i) !$isunknown($past(re_i)) |-> !$isunknown(re_i))
  else $error("eu_ram_1r1w read enable is X");
  write_address_known :
  assert property (@(posedge clk_i) 1'b1 ##1 we_i |-> !$isunknown(waddr_i))
  else $error("eu_ram_1r1w write address is X");
  read_address_known :
  assert property (@(posedge clk_i) 1'b1 ##1 re_i |-> !$isunknown(raddr_i))
  else $error("eu_ram_1r1w read address is X");
  write_address_in_range :
  assert property (@(posedge clk_i) 1'b1 ##1 we_i |-> 32'(waddr_i) < Depth)
  else $error("eu_ram_1r1w write address %0d at or past depth %0d", waddr_i, Depth);
  read_address_in_range :
  assert property (@(posedge clk_i) 1'b1 ##1 re_i |-> 32'(raddr_i) < Depth)
  else $error("eu_ram_1r1w read address %0d at or past depth %0d", raddr_i, Depth);
  if (UseMacro) begin : g_tile_checks
    write_tile_in_range :
    assert property (@(posedge clk_i) 1'b1 ##1 we_i
        |-> 32'(g_macros.write_sel) < g_macros.DepthTiles)
    else $error("eu_ram_1r1w write selects no tile");
    read_tile_in_range :
    assert property (@(posedge clk_i) 1'b1 ##1 re_i
        |-> 32'(g_macros.read_sel) < g_macros.DepthTiles)
    else $error("eu_ram_1r1w read selects no tile");
  end
`endif

endmodule
