// One ASAP7 register file macro with a read and a write port, picked by its shape.
module eu_ram_1r1w_macro #(
    parameter  int unsigned MacroDepth = 64,
    parameter  int unsigned MacroWidth = 64,
    localparam int unsigned AddrWidth  = $clog2(MacroDepth)
) (
    input  logic                  clk_i,
    input  logic                  we_i,
    input  logic [ AddrWidth-1:0] waddr_i,
    input  logic [MacroWidth-1:0] wdata_i,
    input  logic                  re_i,
    input  logic [ AddrWidth-1:0] raddr_i,
    output logic [MacroWidth-1:0] rdata_o
);

  // MACRO BY SHAPE
  if (MacroDepth == 128 && MacroWidth == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ('1)
    );
  end else if (MacroDepth == 64 && MacroWidth == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ('1)
    );
  end else if (MacroDepth == 32 && MacroWidth == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ('1)
    );
  end else begin : g_unknown
    $error("eu_ram_1r1w_macro has no macro of this shape");
  end

  // ASSERTIONS
  // The macro has no reset, so checks start at the second edge, as in eu_ram_1r1w.
`ifndef SYNTHESIS
  write_enable_known :
  assert property (@(posedge clk_i) !$isunknown($past(we_i)) |-> !$isunknown(we_i))
  else $error("eu_ram_1r1w_macro write enable is X");
  read_enable_known :
  assert property (@(posedge clk_i) !$isunknown($past(re_i)) |-> !$isunknown(re_i))
  else $error("eu_ram_1r1w_macro read enable is X");
  write_address_known :
  assert property (@(posedge clk_i) 1'b1 ##1 we_i |-> !$isunknown(waddr_i))
  else $error("eu_ram_1r1w_macro write address is X");
  read_address_known :
  assert property (@(posedge clk_i) 1'b1 ##1 re_i |-> !$isunknown(raddr_i))
  else $error("eu_ram_1r1w_macro read address is X");
  write_address_in_range :
  assert property (@(posedge clk_i) 1'b1 ##1 we_i |-> 32'(waddr_i) < MacroDepth)
  else $error("eu_ram_1r1w_macro write address %0d at or past depth %0d", waddr_i, MacroDepth);
  read_address_in_range :
  assert property (@(posedge clk_i) 1'b1 ##1 re_i |-> 32'(raddr_i) < MacroDepth)
  else $error("eu_ram_1r1w_macro read address %0d at or past depth %0d", raddr_i, MacroDepth);
  // The wrapper's read mux relies on an idle read port holding its last word.
  read_data_held :
  assert property (@(posedge clk_i) 1'b1 ##1 !re_i |=> $stable(rdata_o))
  else $error("eu_ram_1r1w_macro output changed while the read port is idle");
`endif

endmodule
