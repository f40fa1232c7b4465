// Prototype banks with two taps per word, the closing phase in a side register file.
module eu_rs_proto
  import eu_pkg::*;
#(
    parameter  eu_cfg_t     Cfg            = EuCfgDefault,
    localparam int unsigned CoefWidth      = 18,
    localparam int unsigned ProtoDepth     = Cfg.RsPhases * Cfg.RsTaps,
    localparam int unsigned ProtoAddrWidth = $clog2(ProtoDepth)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  eu_tbl_wr_t                      tbl_wr_i,
    input  logic                            read_en_i,
    input  logic                            read_bank_i,
    input  logic       [ProtoAddrWidth-1:0] read_addr_i,  // 64 ph + k
    output logic       [     CoefWidth-1:0] read_data_o
);

  // SIZES
  // Phases 0 to 63 fill a 2048-word macro, so the closing phase of both banks sits apart with one
  // tap per word, where a host write needs no merge and never takes the job's read port.
  localparam int unsigned TapsPerWord = 2;
  localparam int unsigned WordWidth = TapsPerWord * CoefWidth;
  localparam int unsigned MainDepth = (Cfg.RsPhases - 1) * Cfg.RsTaps;
  localparam int unsigned Rows = MainDepth / TapsPerWord;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned TapWidth = $clog2(Cfg.RsTaps);
  localparam int unsigned SideDepth = 2 * Cfg.RsTaps;
  localparam int unsigned SideAddrWidth = TapWidth + 1;

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [TapsPerWord-1:0][CoefWidth-1:0] word_t;
  typedef logic [SideAddrWidth-1:0] side_addr_t;

  // TABLE WRITE
  logic        table_write;
  logic        write_bank;
  row_t        write_row;
  logic        write_lane;
  word_t [1:0] bank_rdata;
  word_t       merged;
  logic        port_en;
  logic        port_we;
  logic        port_bank;
  row_t        port_row;

  logic        side_write;

  assign table_write = tbl_wr_i.valid && tbl_wr_i.table_id == TblRsProto
                       && 32'(tbl_wr_i.addr) < MainDepth;
  assign side_write = tbl_wr_i.valid && tbl_wr_i.table_id == TblRsProto
                      && 32'(tbl_wr_i.addr) >= MainDepth && 32'(tbl_wr_i.addr) < ProtoDepth;
  assign write_bank = tbl_wr_i.bank;
  assign write_row = RowWidth'(tbl_wr_i.addr[ProtoAddrWidth-1:1]);
  assign write_lane = tbl_wr_i.addr[0];

  eu_tbl_merge #(
      .Rams     (2),
      .Lanes    (TapsPerWord),
      .LaneWidth(CoefWidth),
      .RowWidth (RowWidth)
  ) u_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (table_write),
      .write_ram_i (write_bank),
      .write_row_i (write_row),
      .write_lane_i(write_lane),
      .write_data_i(tbl_wr_i.data[CoefWidth-1:0]),
      .ram_rdata_i (bank_rdata),
      .port_en_o   (port_en),
      .port_we_o   (port_we),
      .port_ram_o  (port_bank),
      .port_row_o  (port_row),
      .port_wdata_o(merged)
  );

  // BANKS
  row_t read_row;
  logic read_main;
  logic read_bank_q;
  logic read_lane_q;
  logic read_side_q;

  assign read_main = read_en_i && 32'(read_addr_i) < MainDepth;
  assign read_row  = RowWidth'(read_addr_i[ProtoAddrWidth-1:1]);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic port_here;
    logic read_here;

    assign port_here = port_en && port_bank == 1'(bank);
    assign read_here = read_main && read_bank_i == 1'(bank);

    eu_ram_sp #(
        .Depth(Rows),
        .Width(WordWidth)
    ) u_proto (
        .clk_i  (clk_i),
        .ce_i   (port_here || read_here),
        .we_i   (port_here && port_we),
        .addr_i (port_here ? port_row : read_row),
        .wdata_i(merged),
        .rdata_o(bank_rdata[bank])
    );
  end

  // CLOSING PHASE
  logic [CoefWidth-1:0] side_rdata;

  eu_ram_1r1w #(
      .Depth(SideDepth),
      .Width(CoefWidth)
  ) u_side (
      .clk_i  (clk_i),
      .we_i   (side_write),
      .waddr_i({tbl_wr_i.bank, tbl_wr_i.addr[TapWidth-1:0]}),
      .wdata_i(tbl_wr_i.data[CoefWidth-1:0]),
      .re_i   (read_en_i && !read_main),
      .raddr_i(side_addr_t'({read_bank_i, read_addr_i[TapWidth-1:0]})),
      .rdata_o(side_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (read_en_i) begin
      read_bank_q <= read_bank_i;
      read_lane_q <= read_addr_i[0];
      read_side_q <= !read_main;
    end
  end

  assign read_data_o = read_side_q ? side_rdata : bank_rdata[read_bank_q][read_lane_q];

  // ASSERTIONS
  if (MainDepth % TapsPerWord != 0 || Cfg.RsTaps != 2 ** TapWidth) begin : g_depth_check
    $error("eu_rs_proto needs an even number of words and a power of two of taps");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(port_en && read_en_i && port_bank == read_bank_i))
  else $error("%m: prototype bank written while it is read");

endmodule
