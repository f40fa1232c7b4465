// Pipelined floating-point multiplier.
module eu_fp_mul #(
    parameter  type         tag_t      = logic,
    parameter  int unsigned ChunkWidth = 12,     // multiplier bits per partial product
    localparam int unsigned Latency    = 4
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  eu_pkg::eu_float_t a_i,
    input  eu_pkg::eu_float_t b_i,
    input  tag_t              tag_i,
    output logic              valid_o,
    output eu_pkg::eu_float_t result_o,
    output tag_t              tag_o
);

  // Exponent 0 reads as zero and results below the normal range flush to
  // zero. Results past the largest finite value saturate to it, and
  // exponent 255 is read as an ordinary exponent.

  // MULTIPLY
  logic        [47:0] product;
  logic signed [ 9:0] exp_q   [2];
  logic        [ 1:0] sign_q;
  logic        [ 1:0] zero_q;

  eu_umul #(
      .AWidth    (24),
      .BWidth    (24),
      .ChunkWidth(ChunkWidth)
  ) u_mul (
      .clk_i    (clk_i),
      .a_i      ({1'b1, a_i.frac}),
      .b_i      ({1'b1, b_i.frac}),
      .product_o(product)
  );

  always_ff @(posedge clk_i) begin
    exp_q[0]  <= 10'(a_i.exp) + 10'(b_i.exp) - 10'sd127;
    sign_q[0] <= a_i.sign ^ b_i.sign;
    zero_q[0] <= (a_i.exp == '0) || (b_i.exp == '0);
    exp_q[1]  <= exp_q[0];
    sign_q[1] <= sign_q[0];
    zero_q[1] <= zero_q[0];
  end

  // NORMALIZE AND ROUND
  logic        [23:0] mantissa;
  logic               guard;
  logic               sticky;
  logic signed [ 9:0] norm_exp;
  logic        [24:0] rounded_q;
  logic signed [ 9:0] exp_round_q;
  logic               sign_round_q;
  logic               zero_round_q;

  always_comb begin
    if (product[47]) begin
      mantissa = product[47:24];
      guard    = product[23];
      sticky   = (product[22:0] != '0);
      norm_exp = exp_q[1] + 10'sd1;
    end else begin
      mantissa = product[46:23];
      guard    = product[22];
      sticky   = (product[21:0] != '0);
      norm_exp = exp_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    rounded_q    <= {1'b0, mantissa} + 25'(guard && (sticky || mantissa[0]));
    exp_round_q  <= norm_exp;
    sign_round_q <= sign_q[1];
    zero_round_q <= zero_q[1];
  end

  // PACK
  logic signed [ 9:0] final_exp;
  logic        [22:0] final_frac;

  assign final_exp  = exp_round_q + 10'(rounded_q[24]);
  assign final_frac = rounded_q[24] ? rounded_q[23:1] : rounded_q[22:0];

  always_ff @(posedge clk_i) begin
    if (zero_round_q || final_exp <= 0) begin
      result_o <= '{sign: sign_round_q, exp: '0, frac: '0};
    end else if (final_exp >= 255) begin
      result_o <= '{sign: sign_round_q, exp: 8'd254, frac: '1};
    end else begin
      result_o <= '{sign: sign_round_q, exp: final_exp[7:0], frac: final_frac};
    end
  end

  // VALID AND TAG
  eu_valid_pipe #(
      .Latency(Latency),
      .tag_t  (tag_t)
  ) u_valid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .tag_i  (tag_i),
      .valid_o(valid_o),
      .tag_o  (tag_o)
  );

endmodule
