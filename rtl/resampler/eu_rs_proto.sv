// Prototype banks with two taps per word and read-modify-write of host table writes.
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
  localparam int unsigned TapsPerWord = 2;
  localparam int unsigned WordWidth = TapsPerWord * CoefWidth;
  localparam int unsigned Rows = ProtoDepth / TapsPerWord;
  localparam int unsigned RowWidth = $clog2(Rows);

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [TapsPerWord-1:0][CoefWidth-1:0] word_t;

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

  assign table_write = tbl_wr_i.valid && tbl_wr_i.table_id == TblRsProto
                       && 32'(tbl_wr_i.addr) < ProtoDepth;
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
  logic read_bank_q;
  logic read_lane_q;

  assign read_row = RowWidth'(read_addr_i[ProtoAddrWidth-1:1]);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic port_here;
    logic read_here;

    assign port_here = port_en && port_bank == 1'(bank);
    assign read_here = read_en_i && read_bank_i == 1'(bank);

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

  always_ff @(posedge clk_i) begin
    if (read_en_i) begin
      read_bank_q <= read_bank_i;
      read_lane_q <= read_addr_i[0];
    end
  end

  assign read_data_o = bank_rdata[read_bank_q][read_lane_q];

  // ASSERTIONS
  if (ProtoDepth % TapsPerWord != 0) begin : g_depth_check
    $error("eu_rs_proto needs an even number of prototype words");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(port_en && read_en_i && port_bank == read_bank_i))
  else $error("%m: prototype bank written while it is read");

endmodule
