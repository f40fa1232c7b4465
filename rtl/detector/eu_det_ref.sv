// Reference banks of two eight-lane groups per word with read-modify-write of host table writes.
module eu_det_ref
  import eu_pkg::*;
  import eu_det_pkg::*;
#(
    parameter eu_cfg_t Cfg       = EuCfgDefault,
    parameter type     ref_req_t = eu_ref_rd_req_t,
    parameter type     ref_rsp_t = eu_ref_rd_rsp_t
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  eu_tbl_wr_t                                     tbl_wr_i,
    // correlator read, one group of eight samples
    input  logic                                           corr_read_i,
    input  logic                                           corr_post_i,
    input  logic                                           corr_bank_i,
    input  logic       [RowLog2-1:0]                       corr_row_i,
    output logic       [        1:0][1:0][Lanes-1:0][15:0] rdata_o,      // by table and bank
    // read port of the refinement pass
    input  ref_req_t                                       ref_req_i,
    output ref_rsp_t                                       ref_rsp_o
);

  // SIZES
  localparam int unsigned LaneWidth = 16;
  localparam int unsigned WordLanes = 2 * Lanes;  // an even and an odd group
  localparam int unsigned LaneLog2 = $clog2(WordLanes);
  localparam int unsigned WordLog2 = HistLog2 - LaneLog2;
  localparam int unsigned Rams = 4;  // two tables of two banks

  typedef logic [WordLog2-1:0] row_t;
  typedef logic [$clog2(Rams)-1:0] ram_t;  // table, then bank
  typedef logic [WordLanes-1:0][LaneWidth-1:0] word_t;

  // TABLE WRITE
  logic                 table_write;
  ram_t                 write_ram;
  row_t                 write_row;
  logic  [LaneLog2-1:0] write_lane;
  word_t [    Rams-1:0] ram_rdata;
  word_t                merged;
  logic                 port_en;
  logic                 port_we;
  ram_t                 port_ram;
  row_t                 port_row;

  assign table_write = tbl_wr_i.valid && (tbl_wr_i.addr[13:HistLog2] == '0)
                       && (tbl_wr_i.table_id == TblPreamble || tbl_wr_i.table_id == TblPostamble);
  assign write_ram = {tbl_wr_i.table_id == TblPostamble, tbl_wr_i.bank};
  assign write_row = tbl_wr_i.addr[HistLog2-1:LaneLog2];
  assign write_lane = tbl_wr_i.addr[LaneLog2-1:0];

  eu_tbl_merge #(
      .Rams     (Rams),
      .Lanes    (WordLanes),
      .LaneWidth(LaneWidth),
      .RowWidth (WordLog2)
  ) u_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (table_write),
      .write_ram_i (write_ram),
      .write_row_i (write_row),
      .write_lane_i(write_lane),
      .write_data_i(tbl_wr_i.data[LaneWidth-1:0]),
      .ram_rdata_i (ram_rdata),
      .port_en_o   (port_en),
      .port_we_o   (port_we),
      .port_ram_o  (port_ram),
      .port_row_o  (port_row),
      .port_wdata_o(merged)
  );

  // REFINEMENT READ ARBITRATION
  // A refinement read waits while the correlator or the merge port holds its RAM.
  ram_t corr_ram;
  ram_t side_ram;
  logic side_take;

  assign corr_ram = {corr_post_i, corr_bank_i};
  assign side_ram = {ref_req_i.post, ref_req_i.bank};
  assign side_take = ref_req_i.valid && !(corr_read_i && corr_ram == side_ram)
                     && !(port_en && port_ram == side_ram);

  // RAMS
  logic corr_odd_q;  // group of the last correlator read within its word

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_odd_q <= 1'b0;
    end else if (corr_read_i) begin
      corr_odd_q <= corr_row_i[0];
    end
  end

  for (genvar ram = 0; ram < Rams; ram++) begin : g_ram
    logic port_here;
    logic corr_here;
    logic side_here;
    row_t addr;

    assign port_here = port_en && port_ram == ram_t'(ram);
    assign corr_here = corr_read_i && corr_ram == ram_t'(ram);
    assign side_here = side_take && side_ram == ram_t'(ram);
    assign addr = port_here ? port_row : corr_here ? corr_row_i[RowLog2-1:1]
                : ref_req_i.addr[HistLog2-1:LaneLog2];

    eu_ram_sp #(
        .Depth(1 << WordLog2),
        .Width(WordLanes * LaneWidth)
    ) u_ref (
        .clk_i  (clk_i),
        .ce_i   (port_here || corr_here || side_here),
        .we_i   (port_here && port_we),
        .addr_i (addr),
        .wdata_i(merged),
        .rdata_o(ram_rdata[ram])
    );

    assign rdata_o[ram/2][ram%2] = ram_rdata[ram][corr_odd_q*Lanes+:Lanes];
  end

  // REFINEMENT READ RESPONSE
  logic                 side_valid_q;
  logic                 side_data_valid_q;
  ram_t                 side_ram_q;
  logic [ LaneLog2-1:0] side_lane_q;
  logic [LaneWidth-1:0] side_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q      <= 1'b0;
      side_data_valid_q <= 1'b0;
      side_ram_q        <= '0;
      side_lane_q       <= '0;
      side_data_q       <= '0;
    end else begin
      side_valid_q      <= side_take;
      side_data_valid_q <= side_valid_q;
      side_ram_q        <= side_ram;
      side_lane_q       <= ref_req_i.addr[LaneLog2-1:0];
      if (side_valid_q) begin
        side_data_q <= ram_rdata[side_ram_q][side_lane_q];
      end
    end
  end

  always_comb begin
    ref_rsp_o       = '0;
    ref_rsp_o.ready = side_take;
    ref_rsp_o.valid = side_data_valid_q;
    ref_rsp_o.re    = side_data_q[7:0];
    ref_rsp_o.im    = side_data_q[15:8];
  end

  // ASSERTIONS
  side_read_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_take |-> !(corr_read_i && corr_ram == side_ram) && !(port_en && port_ram == side_ram))
  else $error("refinement read granted against the correlator or a table write");

endmodule
