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

  typedef enum logic [1:0] {
    LineEmpty,
    LineWait,   // writes held, the old word not yet read
    LineLoad,   // old word on the bank's read data
    LineClean   // line equals the word in its bank
  } line_e;

  // TABLE WRITE
  logic table_write;
  logic write_bank;
  row_t write_row;
  logic write_lane;
  logic same_line;

  line_e line_state_q;
  logic line_bank_q;
  row_t line_row_q;
  word_t line_data_q;
  logic [TapsPerWord-1:0] line_mask_q;  // lanes written since the line was opened
  word_t bank_rdata[2];
  word_t merged;

  assign table_write = tbl_wr_i.valid && tbl_wr_i.table_id == TblRsProto
                       && 32'(tbl_wr_i.addr) < ProtoDepth;
  assign write_bank = tbl_wr_i.bank;
  assign write_row = RowWidth'(tbl_wr_i.addr[ProtoAddrWidth-1:1]);
  assign write_lane = tbl_wr_i.addr[0];
  assign same_line = line_state_q != LineEmpty && write_bank == line_bank_q
                     && write_row == line_row_q;

  // The old word fills only the lanes that no write has touched since the line opened.
  always_comb begin
    merged = line_data_q;
    if (line_state_q == LineLoad) begin
      for (int lane = 0; lane < TapsPerWord; lane++) begin
        if (!line_mask_q[lane]) begin
          merged[lane] = bank_rdata[line_bank_q][lane];
        end
      end
    end
    if (table_write && same_line) begin
      merged[write_lane] = tbl_wr_i.data[CoefWidth-1:0];
    end
  end

  // MERGE PORT
  // A line is read once and then written through on every write that hits it. A write to
  // another word in the cycle that writes a line back waits one cycle in the line for its read.
  logic port_en;
  logic port_we;
  logic port_bank;
  row_t port_row;

  always_comb begin
    port_en   = 1'b0;
    port_we   = 1'b0;
    port_bank = line_bank_q;
    port_row  = line_row_q;
    case (line_state_q)
      LineWait: begin
        port_en = 1'b1;
      end
      LineLoad: begin
        port_en = 1'b1;
        port_we = 1'b1;
      end
      default: begin
        if (table_write) begin
          port_en = 1'b1;
          port_we = same_line;
          if (!same_line) begin
            port_bank = write_bank;
            port_row  = write_row;
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_state_q <= LineEmpty;
      line_bank_q  <= 1'b0;
      line_row_q   <= '0;
      line_mask_q  <= '0;
    end else begin
      case (line_state_q)
        LineWait: begin
          line_state_q <= LineLoad;
          if (table_write && same_line) begin
            line_mask_q[write_lane] <= 1'b1;
          end
        end
        LineLoad: begin
          if (table_write && !same_line) begin
            line_state_q <= LineWait;
            line_bank_q <= write_bank;
            line_row_q <= write_row;
            line_mask_q <= '0;
            line_mask_q[write_lane] <= 1'b1;
          end else begin
            line_state_q <= LineClean;
            line_mask_q  <= '0;
          end
        end
        default: begin
          if (table_write && !same_line) begin
            line_state_q <= LineLoad;
            line_bank_q <= write_bank;
            line_row_q <= write_row;
            line_mask_q <= '0;
            line_mask_q[write_lane] <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    case (line_state_q)
      LineWait: begin
        if (table_write && same_line) begin
          line_data_q[write_lane] <= tbl_wr_i.data[CoefWidth-1:0];
        end
      end
      LineLoad: begin
        if (table_write && !same_line) begin
          line_data_q[write_lane] <= tbl_wr_i.data[CoefWidth-1:0];
        end else begin
          line_data_q <= merged;
        end
      end
      default: begin
        if (table_write && same_line) begin
          line_data_q <= merged;
        end else if (table_write) begin
          line_data_q[write_lane] <= tbl_wr_i.data[CoefWidth-1:0];
        end
      end
    endcase
  end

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

  // Register writes come at most every other cycle, so only a bench can break this.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_write && line_state_q == LineWait |-> same_line)
  else $error("%m: three prototype writes to three words in consecutive cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(port_en && read_en_i && port_bank == read_bank_i))
  else $error("%m: prototype bank written while it is read");

endmodule
