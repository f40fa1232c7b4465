// Weighted conj(H) Y and |H|^2 sums over the active channels of a bin.
module eu_comb_mac
  import eu_pkg::*;
  import eu_comb_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  logic                          first_i,       // first channel of the bin
    input  logic                          last_i,        // last channel of the bin
    input  logic signed [SampleWidth-1:0] y_re_i,
    input  logic signed [SampleWidth-1:0] y_im_i,
    input  logic signed [SampleWidth-1:0] h_re_i,
    input  logic signed [SampleWidth-1:0] h_im_i,
    input  weight_t                       num_weight_i,
    input  weight_t                       den_weight_i,
    output logic                          valid_o,
    output bin_sums_t                     sums_o
);

  localparam int unsigned ProdWidth = 2 * SampleWidth;
  localparam int unsigned DotWidth = ProdWidth + 1;
  localparam int unsigned FullWidth = DotWidth + WeightWidth + 1;
  localparam int unsigned Stages = 4;

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [DotWidth-1:0] dot_t;
  typedef logic signed [FullWidth-1:0] full_t;

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] first_q;
  logic [Stages-1:0] last_q;

  // PRODUCTS
  prod_t hr_yr_q, hi_yi_q, hr_yi_q, hi_yr_q, hr_hr_q, hi_hi_q;
  weight_t num_w1_q, den_w1_q;

  always_ff @(posedge clk_i) begin
    hr_yr_q  <= h_re_i * y_re_i;
    hi_yi_q  <= h_im_i * y_im_i;
    hr_yi_q  <= h_re_i * y_im_i;
    hi_yr_q  <= h_im_i * y_re_i;
    hr_hr_q  <= h_re_i * h_re_i;
    hi_hi_q  <= h_im_i * h_im_i;
    num_w1_q <= num_weight_i;
    den_w1_q <= den_weight_i;
  end

  // CONJUGATE PRODUCT AND POWER
  dot_t dot_re_q, dot_im_q, power_q;
  weight_t num_w2_q, den_w2_q;

  always_ff @(posedge clk_i) begin
    dot_re_q <= dot_t'(hr_yr_q) + dot_t'(hi_yi_q);
    dot_im_q <= dot_t'(hr_yi_q) - dot_t'(hi_yr_q);
    power_q  <= dot_t'(hr_hr_q) + dot_t'(hi_hi_q);
    num_w2_q <= num_w1_q;
    den_w2_q <= den_w1_q;
  end

  // WEIGHTING
  function automatic full_t weigh(input dot_t value, input logic [WeightWidth-1:0] mant);
    return full_t'(value) * full_t'({1'b0, mant});
  endfunction

  full_t re_full_q, im_full_q, pw_full_q;
  logic [5:0] num_shift3_q, den_shift3_q;

  always_ff @(posedge clk_i) begin
    re_full_q    <= weigh(dot_re_q, num_w2_q.mant);
    im_full_q    <= weigh(dot_im_q, num_w2_q.mant);
    pw_full_q    <= weigh(power_q, den_w2_q.mant);
    num_shift3_q <= num_w2_q.shift;
    den_shift3_q <= den_w2_q.shift;
  end

  // ALIGN TO THE BLOCK EXPONENT
  // The channel's distance below the block exponent is applied after the product, so weak
  // channels keep every mantissa bit of their weight.
  function automatic acc_t align(input full_t value, input logic [5:0] shift);
    int unsigned total;
    total = WeightShift + int'(shift);
    if (total >= FullWidth) total = FullWidth - 1;
    return acc_t'(value >>> total);
  endfunction

  acc_t term_re_q, term_im_q, term_pw_q;

  always_ff @(posedge clk_i) begin
    term_re_q <= align(re_full_q, num_shift3_q);
    term_im_q <= align(im_full_q, num_shift3_q);
    term_pw_q <= align(pw_full_q, den_shift3_q);
  end

  // ACCUMULATE
  acc_t sum_re_q, sum_im_q, sum_pw_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[Stages-1]) begin
      sum_re_q <= first_q[Stages-1] ? term_re_q : sum_re_q + term_re_q;
      sum_im_q <= first_q[Stages-1] ? term_im_q : sum_im_q + term_im_q;
      sum_pw_q <= first_q[Stages-1] ? term_pw_q : sum_pw_q + term_pw_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
      valid_o <= valid_q[Stages-1] && last_q[Stages-1];
    end
  end

  always_ff @(posedge clk_i) begin
    first_q <= {first_q[Stages-2:0], first_i};
    last_q  <= {last_q[Stages-2:0], last_i};
  end

  assign sums_o.num_re = sum_re_q;
  assign sums_o.num_im = sum_im_q;
  assign sums_o.den    = den_t'(sum_pw_q);

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_q[Stages-1] && !first_q[Stages-1]
                   && $past(
      valid_q[Stages-1] && last_q[Stages-1]
  )))
  else $error("%m: a bin continued after its last channel");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_o && sums_o.den[AccWidth-1]))
  else $error("%m: power sum out of range");

endmodule
