// The y and r pilot arrays of both channels in flight, with their port selection.
module eu_omp_arrays #(
    parameter  eu_pkg::eu_cfg_t Cfg           = eu_pkg::EuCfgDefault,
    localparam int unsigned     WordWidth     = eu_omp_pkg::Lanes * 2 * eu_omp_pkg::CoefWidth,
    localparam int unsigned     WordAddrWidth = Cfg.MaxPilotsLog2 - 3
) (
    input  logic                     clk_i,
    // Loader writes
    input  logic                     load_ctx_i,
    input  logic                     load_we_i,
    input  logic [WordAddrWidth-1:0] load_addr_i,
    input  logic [    WordWidth-1:0] load_word_i,
    // Stream into the transform
    input  logic                     stream_ctx_i,
    input  logic                     stream_re_i,
    input  logic [WordAddrWidth-1:0] stream_addr_i,
    output logic [    WordWidth-1:0] stream_rdata_o,
    // MAC lanes
    input  logic                     mac_ctx_i,
    input  logic                     mac_re_i,
    input  logic [              7:0] mac_raddr_i,
    input  logic                     mac_we_i,
    input  logic [              7:0] mac_waddr_i,
    input  logic [    WordWidth-1:0] mac_wdata_i,
    output logic [    WordWidth-1:0] mac_r_rdata_o,
    output logic [    WordWidth-1:0] mac_y_rdata_o
);

  import eu_omp_pkg::Contexts;
  import eu_omp_pkg::CoefWidth;
  import eu_omp_pkg::Lanes;

  localparam int unsigned Words = 1 << WordAddrWidth;
  localparam int unsigned PilotWidth = 16;  // loaded pilots, before widening
  localparam int unsigned YWidth = Lanes * 2 * PilotWidth;
  localparam int unsigned RMainWidth = YWidth;
  localparam int unsigned RTailWidth = WordWidth - RMainWidth;

  // y holds the pilots as loaded, so its words drop the two sign bits of every part and fill a
  // 256-bit macro. r is split at 256 bits for the same reason.
  function automatic logic [YWidth-1:0] narrow(input logic [WordWidth-1:0] word);
    logic [YWidth-1:0] packed_word;
    for (int part = 0; part < 2 * Lanes; part++) begin
      packed_word[part*PilotWidth+:PilotWidth] = word[part*CoefWidth+:PilotWidth];
    end
    return packed_word;
  endfunction

  function automatic logic [WordWidth-1:0] widen(input logic [YWidth-1:0] packed_word);
    logic [WordWidth-1:0] word;
    for (int part = 0; part < 2 * Lanes; part++) begin
      word[part*CoefWidth+:CoefWidth] =
          CoefWidth'($signed(packed_word[part*PilotWidth+:PilotWidth]));
    end
    return word;
  endfunction

  // One set a context. The loader, the stream and the MAC lanes may each
  // work on a different context in the same cycle.
  logic [Contexts-1:0][   YWidth-1:0] y_rdata;
  logic [Contexts-1:0][WordWidth-1:0] r_rdata;

  for (genvar c = 0; c < Contexts; c++) begin : g_arrays
    logic                     load_here;
    logic                     mac_read;
    logic                     mac_write;
    logic                     stream_here;
    logic                     r_enable;
    logic                     r_write;
    logic [WordAddrWidth-1:0] y_addr;
    logic [WordAddrWidth-1:0] r_addr;
    logic [    WordWidth-1:0] r_wdata;

    assign load_here = load_we_i && (load_ctx_i == 1'(c));
    assign mac_read = mac_re_i && (mac_ctx_i == 1'(c));
    assign mac_write = mac_we_i && (mac_ctx_i == 1'(c));
    assign stream_here = stream_re_i && (stream_ctx_i == 1'(c));
    assign y_addr = load_here ? load_addr_i : WordAddrWidth'(mac_raddr_i);
    assign r_addr      = load_here ? load_addr_i :
                         mac_write ? WordAddrWidth'(mac_waddr_i) :
                         stream_here ? stream_addr_i : WordAddrWidth'(mac_raddr_i);
    assign r_wdata = load_here ? load_word_i : mac_wdata_i;
    assign r_enable = load_here || mac_read || mac_write || stream_here;
    assign r_write = load_here || mac_write;

    eu_ram_sp #(
        .Depth(Words),
        .Width(YWidth)
    ) u_y (
        .clk_i  (clk_i),
        .ce_i   (load_here || mac_read),
        .we_i   (load_here),
        .addr_i (y_addr),
        .wdata_i(narrow(load_word_i)),
        .rdata_o(y_rdata[c])
    );

    eu_ram_sp #(
        .Depth(Words),
        .Width(RMainWidth)
    ) u_r_main (
        .clk_i  (clk_i),
        .ce_i   (r_enable),
        .we_i   (r_write),
        .addr_i (r_addr),
        .wdata_i(r_wdata[RMainWidth-1:0]),
        .rdata_o(r_rdata[c][RMainWidth-1:0])
    );

    eu_ram_sp #(
        .Depth(Words),
        .Width(RTailWidth)
    ) u_r_tail (
        .clk_i  (clk_i),
        .ce_i   (r_enable),
        .we_i   (r_write),
        .addr_i (r_addr),
        .wdata_i(r_wdata[WordWidth-1:RMainWidth]),
        .rdata_o(r_rdata[c][WordWidth-1:RMainWidth])
    );
  end

  assign stream_rdata_o = r_rdata[stream_ctx_i];
  assign mac_r_rdata_o  = r_rdata[mac_ctx_i];
  assign mac_y_rdata_o  = widen(y_rdata[mac_ctx_i]);

  // ASSERTIONS
  // The arrays have no reset, so checks start at the second edge, as in the RAM wrappers. Each
  // array has one port, so an access that loses the address mux would be dropped silently.
`ifndef SYNTHESIS
  logic [3:0] enables;
  assign enables = {load_we_i, stream_re_i, mac_re_i, mac_we_i};

  control_known :
  assert property (@(posedge clk_i) !$isunknown($past(enables)) |-> !$isunknown(enables))
  else $error("OMP array enable is X");
  mac_read_in_range :
  assert property (@(posedge clk_i) 1'b1 ##1 mac_re_i |-> 32'(mac_raddr_i) < Words)
  else $error("OMP array MAC read address %0d at or past %0d words", mac_raddr_i, Words);
  mac_write_in_range :
  assert property (@(posedge clk_i) 1'b1 ##1 mac_we_i |-> 32'(mac_waddr_i) < Words)
  else $error("OMP array MAC write address %0d at or past %0d words", mac_waddr_i, Words);

  load_word_narrow :
  assert property (@(posedge clk_i) 1'b1 ##1 load_we_i |-> widen(
      narrow(load_word_i)
  ) == load_word_i)
  else $error("OMP load word with a part beyond %0d bits", PilotWidth);

  for (genvar c = 0; c < Contexts; c++) begin : g_assert
    load_alone :
    assert property (@(posedge clk_i) 1'b1 ##1 g_arrays[c].load_here |-> !(g_arrays[c].mac_read ||
        g_arrays[c].mac_write || g_arrays[c].stream_here))
    else $error("OMP arrays of context %0d loaded while another client uses them", c);
    stream_alone :
    assert property (@(posedge clk_i) 1'b1 ##1 g_arrays[c].stream_here |-> !(g_arrays[c].mac_read ||
        g_arrays[c].mac_write))
    else $error("r array of context %0d streamed while the MAC lanes use it", c);
  end
`endif

endmodule
