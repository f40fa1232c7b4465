// Per-channel clip count and window energy over the raw ADC samples.
module eu_chan_health
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  eu_mode_t      mode_i,
    input  logic          frame_valid_i,
    input  eu_adc_frame_t frame_i,
    output ch_mask_t      dead_o,
    output ch_mask_t      clip_o
);

  localparam int unsigned Channels = Cfg.NumChannels;
  localparam int unsigned ChannelBits = $clog2(Channels);
  localparam int unsigned CountBits = 17;
  localparam int unsigned EnergyBits = 32;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [EnergyBits-1:0] energy_t;

  eu_adc_frame_t                   frame_q;
  logic                            busy_q;
  logic          [ChannelBits-1:0] channel_q;
  logic          [           31:0] window_q;
  logic                            window_last_q;
  logic                            window_last;

  // Every frame is held and its channels are scanned one per cycle.
  assign window_last = window_q >= ((32'd1 << mode_i.health_log2) - 32'd1);

  // SCAN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      channel_q     <= '0;
      window_q      <= '0;
      window_last_q <= 1'b0;
    end else if (frame_valid_i && !busy_q) begin
      busy_q        <= 1'b1;
      channel_q     <= '0;
      window_last_q <= window_last;
      window_q      <= window_last ? '0 : window_q + 32'd1;
    end else if (busy_q) begin
      channel_q <= channel_q + 1'b1;
      if (channel_q == ChannelBits'(Channels - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_valid_i && !busy_q) begin
      frame_q <= frame_i;
    end
  end

  // MAGNITUDE AND SQUARE
  logic                          scan_valid_q;
  logic        [ChannelBits-1:0] scan_channel_q;
  logic                          scan_last_q;
  logic                          scan_clip_q;
  logic signed [           15:0] scan_scaled_q;
  logic                          square_valid_q;
  logic        [ChannelBits-1:0] square_channel_q;
  logic                          square_last_q;
  logic                          square_clip_q;
  logic        [           31:0] square_q;
  logic signed [   AdcWidth-1:0] sample;
  logic        [   AdcWidth-1:0] magnitude;

  assign sample    = frame_q.sample[channel_q];
  assign magnitude = sample[AdcWidth-1] ? -sample : sample;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_q   <= 1'b0;
      square_valid_q <= 1'b0;
    end else begin
      scan_valid_q   <= busy_q;
      square_valid_q <= scan_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    scan_channel_q   <= channel_q;
    scan_last_q      <= window_last_q;
    scan_clip_q      <= magnitude >= mode_i.clip_level;
    scan_scaled_q    <= 16'(sample >>> 8);
    square_channel_q <= scan_channel_q;
    square_last_q    <= scan_last_q;
    square_clip_q    <= scan_clip_q;
    square_q         <= 32'(scan_scaled_q * scan_scaled_q);
  end

  // WINDOW ACCUMULATION
  // Energy saturates at 2^32 - 1 because only the comparison with the floor matters.
  count_t  [Channels-1:0] count_q;
  energy_t [Channels-1:0] energy_q;
  count_t                 count_next;
  logic    [EnergyBits:0] energy_sum;
  energy_t                energy_next;

  assign count_next  = (count_q[square_channel_q] == '1)
                       ? '1 : count_q[square_channel_q] + count_t'(square_clip_q);
  assign energy_sum = {1'b0, energy_q[square_channel_q]} + {1'b0, square_q};
  assign energy_next = energy_sum[EnergyBits] ? '1 : energy_sum[EnergyBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      energy_q <= '0;
      dead_o   <= '0;
      clip_o   <= '0;
    end else if (square_valid_q) begin
      if (square_last_q) begin
        count_q[square_channel_q]  <= '0;
        energy_q[square_channel_q] <= '0;
        clip_o[square_channel_q]   <= count_next > count_t'(mode_i.clip_limit);
        dead_o[square_channel_q]   <= energy_next < mode_i.dead_floor;
      end else begin
        count_q[square_channel_q]  <= count_next;
        energy_q[square_channel_q] <= energy_next;
      end
    end
  end

  // ASSERTIONS
  // Yosys reads no implications, so synthesis skips them.
`ifndef SYNTHESIS
  frame_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_valid_i |-> !busy_q)
  else $error("eu_chan_health frame arrived during a scan");
`endif

endmodule
