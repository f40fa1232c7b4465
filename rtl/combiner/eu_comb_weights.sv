// Per-block channel weights, gains and noise logarithms of the combiner.
module eu_comb_weights
  import eu_pkg::*;
  import eu_comb_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  ch_mask_t                      chan_mask_i,
    input  logic signed [NumCh-1:0][ 7:0] y_exp_i,
    input  logic signed [NumCh-1:0][ 7:0] h_exp_i,
    input  eu_float_t   [NumCh-1:0]       noise_i,
    input  modulation_e                   modulation_i,
    input  logic        [     15:0]       llr_gain_i,     // unsigned 8.8
    output logic                          done_o,
    output weight_t     [NumCh-1:0]       num_weight_o,
    output weight_t     [NumCh-1:0]       den_weight_o,
    output bexp_t                         ratio_exp_o,    // x = NUM / DEN * 2^ratio_exp
    output bexp_t                         den_exp_o,      // den = DEN * 2^den_exp
    output eu_float_t                     gain_o,         // g * scale^2
    output eu_float_t                     inv_scale_o,
    output logic        [NumCh-1:0][15:0] noise_log_o,    // log2 of the noise, signed 8.8
    // reciprocal in the equalizer
    output logic                          recip_req_o,
    output logic        [     23:0]       recip_x_o,
    output logic        [      2:0]       recip_tag_o,
    input  logic                          recip_valid_i,
    input  logic        [     19:0]       recip_mant_i,
    input  logic        [      5:0]       recip_shift_i,
    input  logic        [      2:0]       recip_tag_i
);

  localparam int unsigned ChWidth = $clog2(NumCh);
  localparam int unsigned LogPoints = 64;

  typedef enum logic [2:0] {
    StIdle,
    StFeed,
    StCollect,
    StMax,
    StScale
  } state_e;

  state_e               state_q;
  logic   [  ChWidth:0] feed_q;
  logic   [  ChWidth:0] got_q;
  logic   [       19:0] mant_q      [NumCh];
  bexp_t                num_exp_q   [NumCh];
  bexp_t                den_exp_c_q [NumCh];
  bexp_t                num_max_q;
  bexp_t                den_max_q;
  logic   [       40:0] gain_prod_q;
  lz_t                  gain_lz_q;

  logic                 recip_valid;
  logic   [       19:0] recip_mant;
  logic   [        5:0] recip_shift;
  logic   [ChWidth-1:0] recip_tag;
  logic   [ChWidth-1:0] feed_ch;

  assign feed_ch = feed_q[ChWidth-1:0];

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      feed_q  <= '0;
      got_q   <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= StFeed;
            feed_q  <= '0;
            got_q   <= '0;
          end
        end
        StFeed: begin
          feed_q <= feed_q + 1'b1;
          if (feed_q == (ChWidth + 1)'(NumCh - 1)) state_q <= StCollect;
        end
        StCollect: begin
          if (got_q == (ChWidth + 1)'(NumCh)) state_q <= StMax;
        end
        StMax:   state_q <= StScale;
        StScale: state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
      if (recip_valid) got_q <= got_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= (state_q == StScale);
    end
  end

  // NOISE RECIPROCALS
  assign recip_req_o = (state_q == StFeed);
  assign recip_x_o   = {1'b1, noise_i[feed_ch].frac};
  assign recip_tag_o = 3'(feed_ch);
  assign recip_valid = recip_valid_i;
  assign recip_mant  = recip_mant_i;
  assign recip_shift = recip_shift_i;
  assign recip_tag   = ChWidth'(recip_tag_i);

  // 1 / sigma^2 = mant * 2^(150 - shift - e) for the noise exponent e.
  always_ff @(posedge clk_i) begin
    if (recip_valid) begin
      mant_q[recip_tag] <= recip_mant;
      num_exp_q[recip_tag] <= bexp_t'(150) - bexp_t'(recip_shift) - bexp_t'(noise_i[recip_tag].exp)
                              + bexp_t'($signed(
          y_exp_i[recip_tag]
      )) + bexp_t'($signed(
          h_exp_i[recip_tag]
      ));
      den_exp_c_q[recip_tag] <= bexp_t'(150) - bexp_t'(recip_shift)
                                - bexp_t'(noise_i[recip_tag].exp)
                                + bexp_t'($signed(
          h_exp_i[recip_tag]
      )) + bexp_t'($signed(
          h_exp_i[recip_tag]
      ));
    end
  end

  // BLOCK EXPONENTS
  function automatic bexp_t masked_max(input bexp_t values[NumCh], input ch_mask_t mask);
    bexp_t level[NumCh];
    for (int c = 0; c < NumCh; c++) begin
      level[c] = mask[c] ? values[c] : bexp_t'(-(1 << (ExpWidth - 1)));
    end
    for (int width = NumCh / 2; width >= 1; width = width / 2) begin
      for (int c = 0; c < width; c++) begin
        level[c] = (level[2*c+1] > level[2*c]) ? level[2*c+1] : level[2*c];
      end
    end
    return level[0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (state_q == StMax) begin
      num_max_q <= masked_max(num_exp_q, chan_mask_i);
      den_max_q <= masked_max(den_exp_c_q, chan_mask_i);
    end
  end

  // WEIGHTS
  function automatic weight_t channel_weight(input logic [19:0] mant, input bexp_t top,
                                             input bexp_t own);
    weight_t result;
    bexp_t   distance;
    distance     = top - own;
    result.mant  = mant;
    result.shift = (distance > bexp_t'(63)) ? 6'd63 : distance[5:0];
    return result;
  endfunction

  always_ff @(posedge clk_i) begin
    if (state_q == StScale) begin
      for (int c = 0; c < NumCh; c++) begin
        num_weight_o[c] <= chan_mask_i[c] ? channel_weight(mant_q[c], num_max_q, num_exp_q[c]) : '0;
        den_weight_o[c] <= chan_mask_i[c] ? channel_weight(
            mant_q[c], den_max_q, den_exp_c_q[c]
        ) : '0;
      end
      ratio_exp_o <= num_max_q - den_max_q;
      den_exp_o   <= den_max_q + bexp_t'(WeightShift);
    end
  end

  // GAIN AND SCALE
  // scale^2 in unsigned 1.24, so g * scale^2 = gain_prod * 2^-32.
  function automatic logic [24:0] scale_square(input modulation_e modulation);
    unique case (modulation)
      ModBpsk:  return 25'd16777216;
      ModQpsk:  return 25'd8388608;
      Mod16Qam: return 25'd1677722;
      default:  return 25'd399458;
    endcase
  endfunction

  always_ff @(posedge clk_i) begin
    if (state_q == StFeed && feed_q == '0) begin
      gain_prod_q <= 41'(llr_gain_i) * 41'(scale_square(modulation_i));
    end
    if (state_q == StMax) begin
      gain_lz_q <= leading_zeros(FloatInWidth'(gain_prod_q));
    end
    if (state_q == StScale) begin
      gain_o <= normalize(FloatInWidth'(gain_prod_q), gain_lz_q, 1'b0, (ExpWidth + 1)'(-32));
      unique case (modulation_i)
        ModBpsk:  inv_scale_o <= 32'h3f80_0000;
        ModQpsk:  inv_scale_o <= 32'h3fb5_04f3;
        Mod16Qam: inv_scale_o <= 32'h404a_62c2;
        default:  inv_scale_o <= 32'h40cf_623a;
      endcase
    end
  end

  // NOISE LOGARITHM
  // log2(1 + f) from a 65-point table with linear interpolation.
  function automatic logic [8:0] log_point(input int unsigned index);
    return 9'($rtoi($ln(1.0 + real'(index) / real'(LogPoints)) / $ln(2.0) * 256.0 + 0.5));
  endfunction

  logic [8:0] log_table[LogPoints+1];

  for (genvar i = 0; i <= LogPoints; i++) begin : g_log
    assign log_table[i] = log_point(i);
  end

  logic [5:0] log_index;
  logic [16:0] log_step;
  logic [8:0] log_frac;
  logic signed [15:0] log_value;

  assign log_index = noise_i[feed_ch].frac[22:17];
  assign log_step  = 17'(log_table[7'(log_index)+7'd1] - log_table[7'(log_index)])
                     * 17'(noise_i[feed_ch].frac[16:9]);
  assign log_frac = log_table[7'(log_index)] + 9'(log_step >> 8);

  always_comb begin
    log_value = 16'((32'(noise_i[feed_ch].exp) - 32'd127) << 8) + 16'(log_frac);
    if (noise_i[feed_ch].exp == 8'd255) log_value = 16'sh7fff;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StFeed) begin
      noise_log_o[feed_ch] <= chan_mask_i[feed_ch] ? log_value : '0;
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && state_q != StIdle))
  else $error("%m: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(recip_valid && state_q != StFeed && state_q != StCollect))
  else $error("%m: reciprocal result outside the collect window");

endmodule
