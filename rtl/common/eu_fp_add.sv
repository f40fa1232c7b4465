// Pipelined floating-point adder and subtractor.
module eu_fp_add #(
    parameter  type         tag_t   = logic,
    localparam int unsigned Latency = 6
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  eu_pkg::eu_float_t a_i,
    input  eu_pkg::eu_float_t b_i,
    input  logic              sub_i,     // 1 gives a - b
    input  tag_t              tag_i,
    output logic              valid_o,
    output eu_pkg::eu_float_t result_o,
    output tag_t              tag_o
);

  // Exponent 0 reads as zero and results below the normal range flush to
  // zero. Results past the largest finite value saturate to it, and
  // exponent 255 is read as an ordinary exponent.
  localparam int unsigned ManWidth = 27;  // hidden bit, 23 fraction bits, guard, round, sticky

  typedef logic [ManWidth-1:0] man_t;

  // UNPACK AND ORDER
  eu_pkg::eu_float_t b_signed;
  logic              a_zero;
  logic              b_zero;
  logic              swap;
  eu_pkg::eu_float_t larger;
  eu_pkg::eu_float_t smaller;

  assign b_signed = '{sign: b_i.sign ^ sub_i, exp: b_i.exp, frac: b_i.frac};
  assign a_zero   = (a_i.exp == '0);
  assign b_zero   = (b_i.exp == '0);
  assign swap     = ({b_i.exp, b_i.frac} > {a_i.exp, a_i.frac});
  assign larger   = swap ? b_signed : a_i;
  assign smaller  = swap ? a_i : b_signed;

  logic       s1_sign;
  logic       s1_subtract;
  logic [7:0] s1_exp;
  logic [7:0] s1_diff;
  man_t       s1_large;
  man_t       s1_small;
  logic       s1_both_zero;
  logic       s1_zero_sign;

  always_ff @(posedge clk_i) begin
    s1_sign      <= larger.sign;
    s1_subtract  <= larger.sign ^ smaller.sign;
    s1_exp       <= larger.exp;
    s1_diff      <= larger.exp - smaller.exp;
    s1_large     <= (larger.exp == '0) ? '0 : {1'b1, larger.frac, 3'b000};
    s1_small     <= (smaller.exp == '0) ? '0 : {1'b1, smaller.frac, 3'b000};
    s1_both_zero <= a_zero && b_zero;
    s1_zero_sign <= a_i.sign && b_signed.sign;
  end

  // ALIGN
  man_t aligned;
  man_t shifted_out;
  logic sticky;

  assign aligned     = (s1_diff >= 8'(ManWidth)) ? '0 : s1_small >> s1_diff;
  assign shifted_out = (s1_diff >= 8'(ManWidth)) ? s1_small : s1_small & ~(man_t'('1) << s1_diff);
  assign sticky      = (shifted_out != '0);

  logic       s2_sign;
  logic       s2_subtract;
  logic [7:0] s2_exp;
  man_t       s2_large;
  man_t       s2_small;
  logic       s2_both_zero;
  logic       s2_zero_sign;

  always_ff @(posedge clk_i) begin
    s2_sign      <= s1_sign;
    s2_subtract  <= s1_subtract;
    s2_exp       <= s1_exp;
    s2_large     <= s1_large;
    s2_small     <= {aligned[ManWidth-1:1], aligned[0] | sticky};
    s2_both_zero <= s1_both_zero;
    s2_zero_sign <= s1_zero_sign;
  end

  // ADD
  logic [ManWidth:0] s3_sum;
  logic              s3_sign;
  logic [       7:0] s3_exp;
  logic              s3_both_zero;
  logic              s3_zero_sign;

  always_ff @(posedge clk_i) begin
    s3_sum       <= s2_subtract ? {1'b0, s2_large} - {1'b0, s2_small}
                                : {1'b0, s2_large} + {1'b0, s2_small};
    s3_sign <= s2_sign;
    s3_exp <= s2_exp;
    s3_both_zero <= s2_both_zero;
    s3_zero_sign <= s2_zero_sign;
  end

  // LEADING ZEROS
  function automatic logic [4:0] leading_zeros(man_t value);
    for (int i = ManWidth - 1; i >= 0; i--) begin
      if (value[i]) return 5'(ManWidth - 1 - i);
    end
    return 5'(ManWidth);
  endfunction

  logic [ManWidth:0] s4_sum;
  logic [       4:0] s4_lz;
  logic              s4_sign;
  logic [       7:0] s4_exp;
  logic              s4_zero;
  logic              s4_zero_sign;

  always_ff @(posedge clk_i) begin
    s4_sum       <= s3_sum;
    s4_lz        <= leading_zeros(s3_sum[ManWidth-1:0]);
    s4_sign      <= s3_sign;
    s4_exp       <= s3_exp;
    s4_zero      <= (s3_sum == '0);
    s4_zero_sign <= s3_both_zero && s3_zero_sign;
  end

  // NORMALIZE
  // A carry shifts right by one and keeps the lost bit as sticky. A left
  // shift past one place only follows a near cancellation, which is exact.
  man_t              normalized;
  logic signed [9:0] norm_exp;

  always_comb begin
    if (s4_sum[ManWidth]) begin
      normalized = {s4_sum[ManWidth:2], s4_sum[1] | s4_sum[0]};
      norm_exp   = 10'(s4_exp) + 10'sd1;
    end else begin
      normalized = s4_sum[ManWidth-1:0] << s4_lz;
      norm_exp   = 10'(s4_exp) - 10'(s4_lz);
    end
  end

  man_t              s5_man;
  logic signed [9:0] s5_exp;
  logic              s5_sign;
  logic              s5_zero;

  always_ff @(posedge clk_i) begin
    s5_man  <= normalized;
    s5_exp  <= norm_exp;
    s5_sign <= s4_zero ? s4_zero_sign : s4_sign;
    s5_zero <= s4_zero;
  end

  // ROUND AND PACK
  logic        [24:0] rounded;
  logic               round_up;
  logic signed [ 9:0] final_exp;
  logic        [22:0] final_frac;

  assign round_up   = s5_man[2] && (s5_man[1] || s5_man[0] || s5_man[3]);
  assign rounded    = {1'b0, s5_man[ManWidth-1:3]} + 25'(round_up);
  assign final_exp  = s5_exp + 10'(rounded[24]);
  assign final_frac = rounded[24] ? rounded[23:1] : rounded[22:0];

  always_ff @(posedge clk_i) begin
    if (s5_zero || final_exp <= 0) begin
      result_o <= '{sign: s5_sign, exp: '0, frac: '0};
    end else if (final_exp >= 255) begin
      result_o <= '{sign: s5_sign, exp: 8'd254, frac: '1};
    end else begin
      result_o <= '{sign: s5_sign, exp: final_exp[7:0], frac: final_frac};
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
