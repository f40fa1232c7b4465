// TDM deserializer for four lines of two 32-bit slots, in the bit-clock domain.
module eu_tdm_rx
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic                                clk_i,          // tdm_bclk
    input  logic                                rst_ni,
    input  logic                                fsync_i,
    input  logic          [Cfg.NumTdmLines-1:0] data_i,
    output logic                                frame_valid_o,
    output eu_adc_frame_t                       frame_o,
    input  logic                                full_i,
    output logic                                frame_err_o,
    output logic                                overflow_o
);

  localparam int unsigned SlotBits = 32;
  localparam int unsigned FrameBits = 2 * SlotBits;
  localparam int unsigned Lines = Cfg.NumTdmLines;
  localparam int unsigned Width = Cfg.AdcWidth;

  typedef logic [$clog2(FrameBits)-1:0] bit_idx_t;

  logic                               locked_q;
  bit_idx_t                           bit_q;
  bit_idx_t                           position;
  logic     [Lines-1:0][SlotBits-1:0] shift_q;
  logic     [Lines-1:0][   Width-1:0] slot0_q;
  logic                               early;
  logic                               late;
  logic                               frame_done;

  // FRAMING
  // The frame sync is sampled together with the first bit of slot 0, so a
  // sync marks position 0 of the current cycle.
  assign position   = fsync_i ? '0 : bit_q;
  assign early      = fsync_i && locked_q && (bit_q != '0);
  assign late       = !fsync_i && locked_q && (bit_q == '0);
  assign frame_done = locked_q && !fsync_i && (bit_q == bit_idx_t'(FrameBits - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      bit_q    <= '0;
    end else if (fsync_i) begin
      locked_q <= 1'b1;
      bit_q    <= bit_idx_t'(1);
    end else if (late) begin
      locked_q <= 1'b0;
      bit_q    <= '0;
    end else if (locked_q) begin
      bit_q <= bit_q + bit_idx_t'(1);
    end
  end

  // SHIFT REGISTERS
  always_ff @(posedge clk_i) begin
    for (int line = 0; line < Lines; line++) begin
      shift_q[line] <= {shift_q[line][SlotBits-2:0], data_i[line]};
      if (position == bit_idx_t'(SlotBits - 1)) begin
        slot0_q[line] <= shift_q[line][SlotBits-2-:Width];
      end
    end
  end

  // FRAME OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_o <= 1'b0;
      frame_err_o   <= 1'b0;
      overflow_o    <= 1'b0;
    end else begin
      frame_valid_o <= frame_done && !full_i;
      frame_err_o   <= early || late;
      overflow_o    <= frame_done && full_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_done) begin
      for (int line = 0; line < Lines; line++) begin
        frame_o.sample[2*line]   <= slot0_q[line];
        frame_o.sample[2*line+1] <= shift_q[line][SlotBits-2-:Width];
      end
    end
  end

  // ASSERTIONS
  // Yosys reads no implications, so synthesis skips them.
`ifndef SYNTHESIS
  counter_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !locked_q |-> bit_q == '0)
  else $error("eu_tdm_rx bit counter running while unlocked");
`endif

endmodule
