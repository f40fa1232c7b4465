// Read-modify-write of narrow host table writes into wide words of one-port RAMs.
module eu_tbl_merge #(
    parameter  int unsigned Rams      = 2,
    parameter  int unsigned Lanes     = 2,
    parameter  int unsigned LaneWidth = 18,
    parameter  int unsigned RowWidth  = 10,
    localparam int unsigned RamWidth  = (Rams > 1) ? $clog2(Rams) : 1,
    localparam int unsigned LaneBits  = (Lanes > 1) ? $clog2(Lanes) : 1
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // host write of one lane
    input  logic                                               write_i,
    input  logic [ RamWidth-1:0]                               write_ram_i,
    input  logic [ RowWidth-1:0]                               write_row_i,
    input  logic [ LaneBits-1:0]                               write_lane_i,
    input  logic [LaneWidth-1:0]                               write_data_i,
    // read data of every RAM, one cycle after its access
    input  logic [     Rams-1:0][    Lanes-1:0][LaneWidth-1:0] ram_rdata_i,
    // merge port, which takes precedence over every other client of its RAM
    output logic                                               port_en_o,
    output logic                                               port_we_o,
    output logic [ RamWidth-1:0]                               port_ram_o,
    output logic [ RowWidth-1:0]                               port_row_o,
    output logic [    Lanes-1:0][LaneWidth-1:0]                port_wdata_o
);

  typedef logic [RamWidth-1:0] ram_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [Lanes-1:0][LaneWidth-1:0] word_t;

  typedef enum logic [1:0] {
    LineEmpty,
    LineWait,   // writes held, the old word not yet read
    LineLoad,   // old word on the RAM's read data
    LineClean   // line equals the word in its RAM
  } line_e;

  line_e             line_state_q;
  ram_t              line_ram_q;
  row_t              line_row_q;
  word_t             line_data_q;
  logic  [Lanes-1:0] line_mask_q;  // lanes written since the line was opened
  logic              same_line;
  word_t             merged;

  assign same_line = line_state_q != LineEmpty && write_ram_i == line_ram_q
                     && write_row_i == line_row_q;

  // MERGED WORD
  // The old word fills only the lanes that no write has touched since the line opened.
  always_comb begin
    merged = line_data_q;
    if (line_state_q == LineLoad) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (!line_mask_q[lane]) begin
          merged[lane] = ram_rdata_i[line_ram_q][lane];
        end
      end
    end
    if (write_i && same_line) begin
      merged[write_lane_i] = write_data_i;
    end
  end

  assign port_wdata_o = merged;

  // MERGE PORT
  // A line is read once and then written through on every write that hits it. A write to
  // another word in the cycle that writes a line back waits one cycle in the line for its read.
  always_comb begin
    port_en_o  = 1'b0;
    port_we_o  = 1'b0;
    port_ram_o = line_ram_q;
    port_row_o = line_row_q;
    case (line_state_q)
      LineWait: begin
        port_en_o = 1'b1;
      end
      LineLoad: begin
        port_en_o = 1'b1;
        port_we_o = 1'b1;
      end
      default: begin
        if (write_i) begin
          port_en_o = 1'b1;
          port_we_o = same_line;
          if (!same_line) begin
            port_ram_o = write_ram_i;
            port_row_o = write_row_i;
          end
        end
      end
    endcase
  end

  // LINE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_state_q <= LineEmpty;
      line_ram_q   <= '0;
      line_row_q   <= '0;
      line_mask_q  <= '0;
    end else begin
      case (line_state_q)
        LineWait: begin
          line_state_q <= LineLoad;
          if (write_i && same_line) begin
            line_mask_q[write_lane_i] <= 1'b1;
          end
        end
        LineLoad: begin
          if (write_i && !same_line) begin
            line_state_q              <= LineWait;
            line_ram_q                <= write_ram_i;
            line_row_q                <= write_row_i;
            line_mask_q               <= '0;
            line_mask_q[write_lane_i] <= 1'b1;
          end else begin
            line_state_q <= LineClean;
            line_mask_q  <= '0;
          end
        end
        default: begin
          if (write_i && !same_line) begin
            line_state_q              <= LineLoad;
            line_ram_q                <= write_ram_i;
            line_row_q                <= write_row_i;
            line_mask_q               <= '0;
            line_mask_q[write_lane_i] <= 1'b1;
          end
        end
      endcase
    end
  end

  // LINE DATA
  always_ff @(posedge clk_i) begin
    case (line_state_q)
      LineWait: begin
        if (write_i && same_line) begin
          line_data_q[write_lane_i] <= write_data_i;
        end
      end
      LineLoad: begin
        if (write_i && !same_line) begin
          line_data_q[write_lane_i] <= write_data_i;
        end else begin
          line_data_q <= merged;
        end
      end
      default: begin
        if (write_i && same_line) begin
          line_data_q <= merged;
        end else if (write_i) begin
          line_data_q[write_lane_i] <= write_data_i;
        end
      end
    endcase
  end

  // ASSERTIONS
  // Register writes come at most every other cycle, so only a bench can break this.
  three_words_in_a_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i && line_state_q == LineWait |-> same_line)
  else $error("%m: three table writes to three words in consecutive cycles");

  lane_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> 32'(write_lane_i) < Lanes)
  else $error("%m: table write to lane %0d of %0d", write_lane_i, Lanes);

  ram_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> 32'(write_ram_i) < Rams)
  else $error("%m: table write to RAM %0d of %0d", write_ram_i, Rams);

endmodule
