// One ASAP7 one-port macro picked by its shape.
module eu_ram_sp_macro #(
    parameter  int unsigned MacroDepth = 256,
    parameter  int unsigned MacroWidth = 32,
    localparam int unsigned AddrWidth  = $clog2(MacroDepth)
) (
    input  logic                  clk_i,
    input  logic                  ce_i,
    input  logic                  we_i,
    input  logic [ AddrWidth-1:0] addr_i,
    input  logic [MacroWidth-1:0] wdata_i,
    output logic [MacroWidth-1:0] rdata_o
);

  // MACRO BY SHAPE
  if (MacroDepth == 2048 && MacroWidth == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 256 && MacroWidth == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 256 && MacroWidth == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 256 && MacroWidth == 34) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 128 && MacroWidth == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 64 && MacroWidth == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 64 && MacroWidth == 28) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 64 && MacroWidth == 25) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 64 && MacroWidth == 21) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 256 && MacroWidth == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 256 && MacroWidth == 64) begin : g_256x64
    fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 512 && MacroWidth == 8) begin : g_512x8
    fakeram_512x8 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 64 && MacroWidth == 22) begin : g_64x22
    fakeram_64x22 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 64 && MacroWidth == 20) begin : g_64x20
    fakeram_64x20 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroDepth == 32 && MacroWidth == 46) begin : g_32x46
    fakeram_32x46 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_unknown
    $error("eu_ram_sp_macro has no macro of this shape");
  end

  // ASSERTIONS
  // The macro has no reset, so checks start at the second edge, as in eu_ram_sp.
`ifndef SYNTHESIS
  enable_known :
  assert property (@(posedge clk_i) !$isunknown($past(ce_i)) |-> !$isunknown(ce_i))
  else $error("eu_ram_sp_macro enable is X");
  access_known :
  assert property (@(posedge clk_i) 1'b1 ##1 ce_i |-> !$isunknown({we_i, addr_i}))
  else $error("eu_ram_sp_macro write enable or address is X");
  address_in_range :
  assert property (@(posedge clk_i) 1'b1 ##1 ce_i |-> 32'(addr_i) < MacroDepth)
  else $error("eu_ram_sp_macro address %0d at or past depth %0d", addr_i, MacroDepth);
  // The wrapper's read mux relies on an idle macro holding its last word.
  read_data_held :
  assert property (@(posedge clk_i) 1'b1 ##1 !ce_i |=> $stable(rdata_o))
  else $error("eu_ram_sp_macro output changed while disabled");
`endif

endmodule
