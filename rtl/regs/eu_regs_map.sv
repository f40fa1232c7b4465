// Subcarrier map storage, two banks with a RAM copy per read port and merged host writes.
module eu_regs_map
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  eu_tbl_wr_t  tbl_wr_i,
    input  eu_map_req_t map_req_a_i,
    output eu_map_rsp_t map_rsp_a_o,
    input  eu_map_req_t map_req_b_i,
    output eu_map_rsp_t map_rsp_b_o
);

  // SIZES
  // A RAM row holds four host words, 32 entries, so a bank copy is one 256x128 macro.
  localparam int unsigned EntriesPerWord = 8;
  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneWidth = 32;
  localparam int unsigned EntryWidth = $bits(map_entry_t);
  localparam int unsigned MapWords = (1 << Cfg.FftMaxLog2) / EntriesPerWord;
  localparam int unsigned Rows = MapWords / Lanes;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned LaneBits = $clog2(Lanes);
  localparam int unsigned SelectWidth = $clog2(EntriesPerWord * Lanes);
  localparam int unsigned NumPorts = 2;
  localparam int unsigned NumBanks = 2;

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [Lanes-1:0][LaneWidth-1:0] row_word_t;

  eu_map_req_t [NumPorts-1:0]                  request;
  logic        [NumPorts-1:0]                  rsp_valid_q;
  logic        [NumPorts-1:0]                  rsp_bank_q;
  logic        [NumPorts-1:0][SelectWidth-1:0] rsp_select_q;
  row_word_t   [NumPorts-1:0][   NumBanks-1:0] rdata;
  row_word_t   [NumBanks-1:0]                  merge_rdata;

  assign request[0] = map_req_a_i;
  assign request[1] = map_req_b_i;

  // TABLE WRITE MERGE
  // A host word fills one lane of a row, so it is merged into the row by read-modify-write.
  // Both copies of a bank take every merge access and stay equal, and the old row is read
  // from the copy of port a.
  logic      table_write;
  logic      port_en;
  logic      port_we;
  logic      port_bank;
  row_t      port_row;
  row_word_t port_wdata;

  assign table_write = tbl_wr_i.valid && (tbl_wr_i.table_id == TblMap);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_merge_rdata
    assign merge_rdata[bank] = rdata[0][bank];
  end

  eu_tbl_merge #(
      .Rams     (NumBanks),
      .Lanes    (Lanes),
      .LaneWidth(LaneWidth),
      .RowWidth (RowWidth)
  ) u_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (table_write),
      .write_ram_i (tbl_wr_i.bank),
      .write_row_i (row_t'(tbl_wr_i.addr[LaneBits+:RowWidth])),
      .write_lane_i(tbl_wr_i.addr[LaneBits-1:0]),
      .write_data_i(tbl_wr_i.data),
      .ram_rdata_i (merge_rdata),
      .port_en_o   (port_en),
      .port_we_o   (port_we),
      .port_ram_o  (port_bank),
      .port_row_o  (port_row),
      .port_wdata_o(port_wdata)
  );

  // RAM COPIES
  // The merge port takes the RAM over for up to three cycles after a write. Bank protection
  // keeps the readers off a bank that is being written.
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      logic merge;
      logic read;
      row_t addr;

      always_comb begin
        merge = port_en && (port_bank == bank[0]);
        read  = request[port].valid && (request[port].bank == bank[0]);
        addr  = merge ? port_row : request[port].index[SelectWidth+:RowWidth];
      end

      eu_ram_sp #(
          .Depth(Rows),
          .Width(Lanes * LaneWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .ce_i   (merge || read),
          .we_i   (merge && port_we),
          .addr_i (addr),
          .wdata_i(port_wdata),
          .rdata_o(rdata[port][bank])
      );
    end
  end

  // RESPONSES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= '0;
      rsp_bank_q   <= '0;
      rsp_select_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        rsp_valid_q[port] <= request[port].valid;
        if (request[port].valid) begin
          rsp_bank_q[port]   <= request[port].bank;
          rsp_select_q[port] <= request[port].index[SelectWidth-1:0];
        end
      end
    end
  end

  eu_map_rsp_t [NumPorts-1:0] response;
  logic [Lanes*LaneWidth-1:0] row_bits;

  always_comb begin
    row_bits = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      response[port].valid = rsp_valid_q[port];
      row_bits = rdata[port][rsp_bank_q[port]];
      response[port].entry = map_entry_t'(row_bits[rsp_select_q[port]*EntryWidth+:EntryWidth]);
    end
  end

  assign map_rsp_a_o = response[0];
  assign map_rsp_b_o = response[1];

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   table_write |-> 32'(tbl_wr_i.addr) < MapWords)
  else $error("map write to word %0d of %0d", tbl_wr_i.addr, MapWords);

  for (genvar port = 0; port < NumPorts; port++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(request[port].valid && port_en && (port_bank == request[port].bank)))
    else $error("map read on port %0d meets a write to its bank", port);
  end

endmodule
