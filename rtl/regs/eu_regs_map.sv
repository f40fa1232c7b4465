// Subcarrier map storage, two banks with a RAM copy per read port.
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

  localparam int unsigned EntriesPerWord = 8;
  localparam int unsigned EntryWidth = $bits(map_entry_t);
  localparam int unsigned MapWords = (1 << Cfg.FftMaxLog2) / EntriesPerWord;
  localparam int unsigned WordAddrWidth = $clog2(MapWords);
  localparam int unsigned SelectWidth = $clog2(EntriesPerWord);
  localparam int unsigned NumPorts = 2;
  localparam int unsigned NumBanks = 2;

  typedef logic [WordAddrWidth-1:0] word_addr_t;

  eu_map_req_t [NumPorts-1:0]                        request;
  logic        [NumPorts-1:0]                        rsp_valid_q;
  logic        [NumPorts-1:0]                        rsp_bank_q;
  logic        [NumPorts-1:0][SelectWidth-1:0]       rsp_select_q;
  logic        [NumPorts-1:0][   NumBanks-1:0][31:0] rdata;

  assign request[0] = map_req_a_i;
  assign request[1] = map_req_b_i;

  // RAM COPIES
  // Table writes go to both port copies of a bank and take the RAM over for the
  // cycle. Bank protection keeps the readers off a bank that is being written.
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      logic       write;
      logic       read;
      word_addr_t addr;

      always_comb begin
        write = tbl_wr_i.valid && (tbl_wr_i.table_id == TblMap) && (tbl_wr_i.bank == bank[0]);
        read = request[port].valid && (request[port].bank == bank[0]);
        addr  = write ? word_addr_t'(tbl_wr_i.addr)
                      : request[port].index[SelectWidth +: WordAddrWidth];
      end

      eu_ram_sp #(
          .Depth(MapWords),
          .Width(32)
      ) u_ram (
          .clk_i  (clk_i),
          .ce_i   (write || read),
          .we_i   (write),
          .addr_i (addr),
          .wdata_i(tbl_wr_i.data),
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

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      response[port].valid = rsp_valid_q[port];
      response[port].entry = map_entry_t'(
          rdata[port][rsp_bank_q[port]][rsp_select_q[port]*EntryWidth+:EntryWidth]);
    end
  end

  assign map_rsp_a_o = response[0];
  assign map_rsp_b_o = response[1];

  // ASSERTIONS
  for (genvar port = 0; port < NumPorts; port++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(request[port].valid && tbl_wr_i.valid && (tbl_wr_i.table_id == TblMap)
                       && (tbl_wr_i.bank == request[port].bank)))
    else $error("map read on port %0d meets a write to its bank", port);
  end

endmodule
