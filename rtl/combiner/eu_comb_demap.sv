// Max-log demapper over the Gray PAM levels of each axis.
module eu_comb_demap
  import eu_pkg::*;
  import eu_comb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  modulation_e modulation_i,
    input  logic        valid_i,
    input  ufix_t       u_re_i,
    input  ufix_t       u_im_i,
    input  eu_float_t   scale_i,
    output logic        valid_o,
    output llr_group_t  group_o
);

  // Levels l = 2i - 7 for i = 0 to 7, in constellation units.
  localparam int unsigned NumLevels = 8;
  localparam int unsigned AxisBits = 3;
  localparam int unsigned MetricWidth = UWidth + 5;
  localparam int unsigned DiffWidth = MetricWidth + 1;
  localparam int unsigned ProdWidth = DiffWidth + 16;

  typedef logic signed [MetricWidth-1:0] metric_t;
  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [ProdWidth-1:0] prod_t;

  localparam metric_t Unused = metric_t'({1'b0, {(MetricWidth - 1) {1'b1}}});

  // GRAY LABELS
  // Bits b0 b1 b2 of an axis, b0 in bit 2 of the label.
  function automatic logic [AxisBits-1:0] level_label(input modulation_e modulation,
                                                      input int unsigned index);
    logic [AxisBits-1:0] labels64[NumLevels];
    logic [AxisBits-1:0] labels16[NumLevels];
    labels64 = '{3'b000, 3'b001, 3'b011, 3'b010, 3'b110, 3'b111, 3'b101, 3'b100};
    labels16 = '{3'b000, 3'b000, 3'b000, 3'b010, 3'b110, 3'b100, 3'b000, 3'b000};
    unique case (modulation)
      Mod64Qam: return labels64[index];
      Mod16Qam: return labels16[index];
      default:  return (index >= NumLevels / 2) ? 3'b100 : 3'b000;
    endcase
  endfunction

  function automatic logic level_used(input modulation_e modulation, input int unsigned index);
    unique case (modulation)
      Mod64Qam: return 1'b1;
      Mod16Qam: return index >= 2 && index <= 5;
      default:  return index == 3 || index == 4;
    endcase
  endfunction

  function automatic int unsigned axis_bits(input modulation_e modulation);
    unique case (modulation)
      Mod64Qam: return 3;
      Mod16Qam: return 2;
      default:  return 1;
    endcase
  endfunction

  // LEVEL METRICS
  // |u - l|^2 - u^2 = l^2 - 2 u l, so each metric is a sum of shifted copies of u.
  function automatic metric_t level_metric(input ufix_t u, input int unsigned index);
    int signed level;
    metric_t   twice_u;
    metric_t   product;
    level   = 2 * int'(index) - 7;
    twice_u = metric_t'(u) <<< 1;
    unique case (level < 0 ? -level : level)
      1:       product = twice_u;
      3:       product = (twice_u <<< 1) + twice_u;
      5:       product = (twice_u <<< 2) + twice_u;
      default: product = (twice_u <<< 3) - twice_u;
    endcase
    if (level < 0) product = -product;
    return metric_t'(level * level) * metric_t'(1 << UFrac) - product;
  endfunction

  logic      valid_q    [        5];
  metric_t   metric_re_q[NumLevels];
  metric_t   metric_im_q[NumLevels];
  eu_float_t scale_q    [        4];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumLevels; i++) begin
      metric_re_q[i] <= level_used(modulation_i, i) ? level_metric(u_re_i, i) : Unused;
      metric_im_q[i] <= level_used(modulation_i, i) ? level_metric(u_im_i, i) : Unused;
    end
    scale_q[0] <= scale_i;
  end

  // NEAREST LEVEL PER BIT VALUE
  // Levels outside the set read as Unused, and the minimum is taken as a tree of depth 3.
  function automatic metric_t set_min(input metric_t metrics[NumLevels],
                                      input modulation_e modulation, input int unsigned position,
                                      input logic value);
    metric_t                level [NumLevels];
    logic    [AxisBits-1:0] label;
    for (int i = 0; i < NumLevels; i++) begin
      label    = level_label(modulation, i);
      level[i] = (label[AxisBits-1-position] == value) ? metrics[i] : Unused;
    end
    for (int width = NumLevels / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = (level[2*i+1] < level[2*i]) ? level[2*i+1] : level[2*i];
      end
    end
    return level[0];
  endfunction

  function automatic diff_t bit_metric(input metric_t metrics[NumLevels],
                                       input modulation_e modulation, input int unsigned position);
    return diff_t'(set_min(metrics, modulation, position, 1'b1)) -
        diff_t'(set_min(metrics, modulation, position, 1'b0));
  endfunction

  diff_t diff_q[LlrPerBin];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < LlrPerBin; j++) begin
      if (j < axis_bits(modulation_i)) begin
        diff_q[j] <= bit_metric(metric_re_q, modulation_i, j);
      end else if (modulation_i != ModBpsk && j < 2 * axis_bits(modulation_i)) begin
        diff_q[j] <= bit_metric(metric_im_q, modulation_i, j - axis_bits(modulation_i));
      end else begin
        diff_q[j] <= '0;
      end
    end
    scale_q[1] <= scale_q[0];
  end

  // SCALE BY g den
  // The scale keeps 16 mantissa bits, so LLR = D * mant * 2^(e - 156).
  prod_t product_q[LlrPerBin];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < LlrPerBin; j++) begin
      product_q[j] <= prod_t'(diff_q[j]) * prod_t'({1'b0, 1'b1, scale_q[1].frac[22:8]});
    end
    scale_q[2] <= scale_q[1];
  end

  // ROUND AND SATURATE
  // The rounding constant is added one stage ahead of the shift to keep the adder and the
  // shifter in separate cycles.
  localparam int unsigned RoundWidth = ProdWidth + 1;

  typedef logic signed [RoundWidth-1:0] round_t;

  function automatic int signed llr_shift(input logic [7:0] exponent);
    return 156 - int'(exponent);
  endfunction

  function automatic round_t add_half(input prod_t product, input logic [7:0] exponent);
    int signed shift;
    shift = llr_shift(exponent);
    if (shift < 1 || shift > int'(ProdWidth)) return round_t'(product);
    return round_t'(product) + (round_t'(1) <<< (shift - 1));
  endfunction

  function automatic llr_t saturate(input round_t value, input logic zero,
                                    input logic [7:0] exponent);
    int signed shift;
    round_t    shifted;
    shift = llr_shift(exponent);
    if (exponent == '0 || zero || shift > int'(ProdWidth)) return '0;
    if (shift <= 0) return value < 0 ? -8'sd127 : 8'sd127;
    shifted = value >>> shift;
    if (shifted > 127) return 8'sd127;
    if (shifted < -127) return -8'sd127;
    return llr_t'(shifted);
  endfunction

  round_t                 rounded_q[LlrPerBin];
  logic   [LlrPerBin-1:0] zero_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < LlrPerBin; j++) begin
      rounded_q[j] <= add_half(product_q[j], scale_q[2].exp);
      zero_q[j]    <= (product_q[j] == '0);
    end
    scale_q[3] <= scale_q[2];
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < LlrPerBin; j++) begin
      group_o.llr[j] <= saturate(rounded_q[j], zero_q[j], scale_q[3].exp);
    end
    unique case (modulation_i)
      ModBpsk:  group_o.count <= 3'd1;
      ModQpsk:  group_o.count <= 3'd2;
      Mod16Qam: group_o.count <= 3'd4;
      default:  group_o.count <= 3'd6;
    endcase
    group_o.marker <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < 5; s++) valid_q[s] <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
      for (int s = 1; s < 5; s++) valid_q[s] <= valid_q[s-1];
    end
  end

  assign valid_o = valid_q[4];

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_q[0] && metric_re_q[3] == Unused))
  else $error("%m: level -1 must be in every constellation");

endmodule
