// Equalized symbol x = num / den and the LLR scale g den for each data bin.
module eu_comb_equalize
  import eu_pkg::*;
  import eu_comb_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  bin_sums_t        sums_i,
    input  bexp_t            ratio_exp_i,
    input  bexp_t            den_exp_i,
    input  eu_float_t        gain_i,
    input  eu_float_t        inv_scale_i,
    // noise reciprocals of the weights, between blocks
    input  logic             noise_valid_i,
    input  logic      [23:0] noise_mant_i,
    input  logic      [ 2:0] noise_tag_i,
    output logic             noise_valid_o,
    output logic      [19:0] noise_recip_mant_o,
    output logic      [ 5:0] noise_recip_shift_o,
    output logic      [ 2:0] noise_tag_o,
    output logic             valid_o,
    output eu_float_t        x_re_o,
    output eu_float_t        x_im_o,
    output ufix_t            u_re_o,               // x / scale, UFrac fraction bits
    output ufix_t            u_im_o,
    output eu_float_t        scale_o               // g den scale^2
);

  typedef struct packed {
    eu_float_t x_re;
    eu_float_t x_im;
    eu_float_t scale;
  } carry_t;

  // RECIPROCAL OF THE POWER SUM
  // The weights borrow the reciprocal for the noise variances of a block before its first bin,
  // which saves a second eu_recip. The two uses never overlap because the bins of a block start
  // only after its weights are done and the pipeline drains before the next block.
  typedef struct packed {
    logic      noise;
    bin_sums_t sums;
  } recip_tag_t;

  logic                      recip_out_valid;
  logic                      recip_valid;
  logic       [        19:0] recip_mant;
  logic       [         5:0] recip_shift;
  recip_tag_t                recip_tag_in;
  recip_tag_t                recip_tag_out;
  bin_sums_t                 recip_sums;
  logic       [AccWidth-1:0] recip_x;

  always_comb begin
    recip_tag_in.noise = noise_valid_i;
    recip_tag_in.sums  = sums_i;
    recip_x            = sums_i.den;
    if (noise_valid_i) begin
      recip_tag_in.sums.den = AccWidth'(noise_tag_i);
      recip_x               = AccWidth'(noise_mant_i);
    end
  end

  eu_recip #(
      .Width    (AccWidth),
      .MantWidth(20),
      .tag_t    (recip_tag_t)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i || noise_valid_i),
      .x_i    (recip_x),
      .tag_i  (recip_tag_in),
      .valid_o(recip_out_valid),
      .mant_o (recip_mant),
      .shift_o(recip_shift),
      .tag_o  (recip_tag_out)
  );

  assign recip_valid         = recip_out_valid && !recip_tag_out.noise;
  assign recip_sums          = recip_tag_out.sums;
  assign noise_valid_o       = recip_out_valid && recip_tag_out.noise;
  assign noise_recip_mant_o  = recip_mant;
  assign noise_recip_shift_o = recip_shift;
  assign noise_tag_o         = recip_tag_out.sums.den[2:0];

  // TO FLOATING POINT
  // 1 / den = mant * 2^-shift with the top mantissa bit at 19.
  function automatic eu_float_t recip_to_float(input logic [19:0] mant, input logic [5:0] shift,
                                               input bexp_t ratio_exp);
    eu_float_t                  result;
    logic signed [ExpWidth+1:0] exponent;
    exponent    = (ExpWidth + 2)'(127 + 19) - (ExpWidth + 2)'(shift) + (ExpWidth + 2)'(ratio_exp);
    result.sign = 1'b0;
    result.frac = {mant[18:0], 4'd0};
    result.exp  = exponent[7:0];
    if (exponent < 1) begin
      result = '0;
    end else if (exponent > 254) begin
      result.exp  = 8'd254;
      result.frac = '1;
    end
    return result;
  endfunction

  function automatic logic [FloatInWidth-1:0] magnitude(input acc_t value);
    logic [AccWidth-1:0] mag;
    mag = value[AccWidth-1] ? AccWidth'(-value) : AccWidth'(value);
    return FloatInWidth'(mag);
  endfunction

  logic lz_valid_q;
  logic [FloatInWidth-1:0] re_mag_q, im_mag_q, den_mag_q;
  logic re_sign_q, im_sign_q;
  lz_t re_lz_q, im_lz_q, den_lz_q;
  logic [19:0] mant_q;
  logic [ 5:0] shift_q;

  always_ff @(posedge clk_i) begin
    re_mag_q  <= magnitude(recip_sums.num_re);
    im_mag_q  <= magnitude(recip_sums.num_im);
    den_mag_q <= FloatInWidth'(recip_sums.den);
    re_sign_q <= recip_sums.num_re[AccWidth-1];
    im_sign_q <= recip_sums.num_im[AccWidth-1];
    re_lz_q   <= leading_zeros(magnitude(recip_sums.num_re));
    im_lz_q   <= leading_zeros(magnitude(recip_sums.num_im));
    den_lz_q  <= leading_zeros(FloatInWidth'(recip_sums.den));
    mant_q    <= recip_mant;
    shift_q   <= recip_shift;
  end

  logic conv_valid_q;
  eu_float_t num_re_f_q, num_im_f_q, recip_f_q, den_f_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lz_valid_q   <= 1'b0;
      conv_valid_q <= 1'b0;
    end else begin
      lz_valid_q   <= recip_valid;
      conv_valid_q <= lz_valid_q;
    end
  end

  // A zero power sum gives x = 0 and a zero scale, so every LLR of the bin is 0.
  always_ff @(posedge clk_i) begin
    num_re_f_q <= normalize(re_mag_q, re_lz_q, re_sign_q, '0);
    num_im_f_q <= normalize(im_mag_q, im_lz_q, im_sign_q, '0);
    den_f_q    <= normalize(den_mag_q, den_lz_q, 1'b0, (ExpWidth + 1)'(den_exp_i));
    recip_f_q  <= (den_mag_q == '0) ? '0 : recip_to_float(mant_q, shift_q, ratio_exp_i);
  end

  // EQUALIZE AND SCALE
  // Each mantissa product is formed whole in one stage. That fits the cycle and takes fewer cells
  // than two 24 x 12 halves and their sum, which is the library default.
  logic x_valid;
  eu_float_t x_re, x_im, scale;

  eu_fp_mul #(
      .ChunkWidth(24)
  ) u_mul_x_re (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (conv_valid_q),
      .a_i     (num_re_f_q),
      .b_i     (recip_f_q),
      .tag_i   (1'b0),
      .valid_o (x_valid),
      .result_o(x_re),
      .tag_o   ()
  );

  eu_fp_mul #(
      .ChunkWidth(24)
  ) u_mul_x_im (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (conv_valid_q),
      .a_i     (num_im_f_q),
      .b_i     (recip_f_q),
      .tag_i   (1'b0),
      .valid_o (),
      .result_o(x_im),
      .tag_o   ()
  );

  eu_fp_mul #(
      .ChunkWidth(24)
  ) u_mul_scale (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (conv_valid_q),
      .a_i     (den_f_q),
      .b_i     (gain_i),
      .tag_i   (1'b0),
      .valid_o (),
      .result_o(scale),
      .tag_o   ()
  );

  // CONSTELLATION UNITS
  logic u_valid;
  eu_float_t u_re_f, u_im_f;
  carry_t carry_in, carry_out;

  assign carry_in = '{x_re: x_re, x_im: x_im, scale: scale};

  eu_fp_mul #(
      .tag_t     (carry_t),
      .ChunkWidth(24)
  ) u_mul_u_re (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (x_valid),
      .a_i     (x_re),
      .b_i     (inv_scale_i),
      .tag_i   (carry_in),
      .valid_o (u_valid),
      .result_o(u_re_f),
      .tag_o   (carry_out)
  );

  eu_fp_mul #(
      .ChunkWidth(24)
  ) u_mul_u_im (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (x_valid),
      .a_i     (x_im),
      .b_i     (inv_scale_i),
      .tag_i   (1'b0),
      .valid_o (),
      .result_o(u_im_f),
      .tag_o   ()
  );

  // TO FIXED POINT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= u_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    u_re_o  <= float_to_fixed(u_re_f);
    u_im_o  <= float_to_fixed(u_im_f);
    x_re_o  <= carry_out.x_re;
    x_im_o  <= carry_out.x_im;
    scale_o <= carry_out.scale;
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_i && noise_valid_i))
  else $error("%m: bin and noise reciprocal in the same cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_o && scale_o.sign))
  else $error("%m: negative LLR scale");

endmodule
