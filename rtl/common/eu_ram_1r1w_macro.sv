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

endmodule
