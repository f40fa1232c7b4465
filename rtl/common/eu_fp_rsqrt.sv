// Pipelined floating-point reciprocal square root, table seed and two Newton steps.
module eu_fp_rsqrt #(
    parameter  type         tag_t   = logic,
    localparam int unsigned Latency = 15
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  eu_pkg::eu_float_t x_i,
    input  tag_t              tag_i,
    output logic              valid_o,
    output eu_pkg::eu_float_t result_o,
    output tag_t              tag_o
);

  // The sign of x_i is ignored, so a slightly negative value from rounding
  // still gives a usable result. A zero input (exponent 0) gives the largest
  // finite value.
  localparam int unsigned TableBits = 7;
  localparam int unsigned SeedWidth = 10;  // y0, unsigned 0.10

  typedef logic [SeedWidth-1:0] seed_t;
  localparam real ScaleSeed = 2.0 ** SeedWidth;

  // SEED TABLE
  // The mantissa m lies in [1, 4), doubled when the unbiased exponent is odd.
  // Entry {odd, j} is 1/sqrt(m) at the centre of bin j of its octave.
  function automatic seed_t seed_entry(int unsigned index);
    real centre;
    centre = 1.0 + (real'(index % (2 ** TableBits)) + 0.5) / real'(2 ** TableBits);
    if (index >= 2 ** TableBits) centre = 2.0 * centre;
    return seed_t'($rtoi(ScaleSeed / $sqrt(centre) + 0.5));
  endfunction

  seed_t seed_table[2**(TableBits+1)];

  for (genvar i = 0; i < 2 ** (TableBits + 1); i++) begin : g_table
    assign seed_table[i] = seed_entry(i);
  end

  // PIPELINE REGISTERS
  // Each array holds a value at the output of the stage given by its index.
  logic [24:0] mant_q[1:9];  // m, unsigned 2.23
  logic [8:0] exp_q[1:14];  // biased result exponent for y in [0.5, 1)
  logic zero_q[1:14];
  logic [TableBits:0] index_q;
  seed_t seed_q[2:6];
  logic [19:0] seed_sq_q;  // y0^2, 0.20
  logic [37:0] prod0_q;  // m y0^2, 2.36
  logic signed [15:0] delta0_q;  // 1 - m y0^2, 0.22
  logic signed [25:0] corr0_q;  // y0 (1 - m y0^2), 0.32
  logic [23:0] y1_q[7:13];  // 0.24
  /* verilator lint_off UNUSEDSIGNAL */
  logic [47:0] y1_sq;  // y1^2, 0.48, cut to 0.30
  /* verilator lint_on UNUSEDSIGNAL */
  logic [54:0] prod1;  // m y1^2, 2.53
  logic signed [17:0] delta1_q;  // 1 - m y1^2, 0.32
  logic signed [41:0] corr1_q;  // y1 (1 - m y1^2), 0.56
  logic [30:0] y2_q;  // 0.30

  // UNPACK
  logic odd;
  logic signed [9:0] half_exp;
  logic unused_sign;

  assign odd         = !x_i.exp[0];  // unbiased exponent e - 127 is odd
  assign half_exp    = $signed(10'(x_i.exp) - 10'd127 - 10'(odd)) >>> 1;
  assign unused_sign = x_i.sign;

  always_ff @(posedge clk_i) begin
    mant_q[1] <= {1'b1, x_i.frac, 1'b0} >> !odd;
    index_q   <= {odd, x_i.frac[22-:TableBits]};
    exp_q[1]  <= 9'(10'sd126 - half_exp);
    zero_q[1] <= (x_i.exp == '0);
  end

  // FIRST NEWTON STEP
  // y1 = y0 + y0 (1 - m y0^2) / 2, on a cut mantissa because y0 has only
  // nine good bits.
  logic signed [38:0] residual0;

  assign residual0 = 39'sd1 <<< 36;

  always_ff @(posedge clk_i) begin
    seed_q[2] <= seed_table[index_q];
    seed_sq_q <= 20'(seed_q[2]) * 20'(seed_q[2]);
    prod0_q   <= 38'(mant_q[3][24:7]) * 38'(seed_sq_q);
    delta0_q  <= 16'((residual0 - $signed(39'(prod0_q))) >>> 14);
    corr0_q   <= $signed({1'b0, seed_q[5]}) * delta0_q;
    y1_q[7]   <= 24'({seed_q[6], 14'd0}) + 24'(corr0_q >>> 9);
  end

  // SECOND NEWTON STEP
  eu_umul #(
      .AWidth    (24),
      .BWidth    (24),
      .ChunkWidth(12)
  ) u_y1_sq (
      .clk_i    (clk_i),
      .a_i      (y1_q[7]),
      .b_i      (y1_q[7]),
      .product_o(y1_sq)
  );

  eu_umul #(
      .AWidth    (25),
      .BWidth    (30),
      .ChunkWidth(15)
  ) u_prod1 (
      .clk_i    (clk_i),
      .a_i      (mant_q[9]),
      .b_i      (y1_sq[47:18]),
      .product_o(prod1)
  );

  logic signed [56:0] residual1;

  assign residual1 = 57'sd1 <<< 53;

  always_ff @(posedge clk_i) begin
    delta1_q <= 18'((residual1 - $signed(57'(prod1))) >>> 21);
    corr1_q  <= $signed({1'b0, y1_q[12]}) * delta1_q;
    y2_q     <= 31'({y1_q[13], 6'd0}) + 31'(corr1_q >>> 27);
  end

  // DELAY LINES
  always_ff @(posedge clk_i) begin
    for (int i = 2; i <= 9; i++) mant_q[i] <= mant_q[i-1];
    for (int i = 2; i <= 14; i++) begin
      exp_q[i]  <= exp_q[i-1];
      zero_q[i] <= zero_q[i-1];
    end
    for (int i = 3; i <= 6; i++) seed_q[i] <= seed_q[i-1];
    for (int i = 8; i <= 13; i++) y1_q[i] <= y1_q[i-1];
  end

  // ROUND AND PACK
  logic [23:0] mantissa;
  logic        guard;
  logic        sticky;
  logic [ 8:0] norm_exp;
  logic [24:0] rounded;
  logic [ 7:0] final_exp;

  always_comb begin
    if (y2_q[30]) begin
      mantissa = y2_q[30:7];
      guard    = y2_q[6];
      sticky   = (y2_q[5:0] != '0);
      norm_exp = exp_q[14] + 9'd1;
    end else begin
      mantissa = y2_q[29:6];
      guard    = y2_q[5];
      sticky   = (y2_q[4:0] != '0);
      norm_exp = exp_q[14];
    end
    rounded   = {1'b0, mantissa} + 25'(guard && (sticky || mantissa[0]));
    final_exp = 8'(norm_exp + 9'(rounded[24]));
  end

  always_ff @(posedge clk_i) begin
    if (zero_q[14]) begin
      result_o <= '{sign: 1'b0, exp: 8'd254, frac: '1};
    end else begin
      result_o <= '{
          sign: 1'b0,
          exp: final_exp,
          frac: rounded[24] ? rounded[23:1] : rounded[22:0]
      };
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
