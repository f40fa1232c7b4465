// Pipelined reciprocal by table seed and one Newton step.
module eu_recip #(
    parameter  int unsigned Width      = 32,
    parameter  int unsigned MantWidth  = 20,
    parameter  type         tag_t      = logic,
    localparam int unsigned ShiftWidth = $clog2(MantWidth + Width),
    localparam int unsigned Latency    = 6
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic [     Width-1:0] x_i,
    input  tag_t                  tag_i,
    output logic                  valid_o,
    output logic [ MantWidth-1:0] mant_o,   // top bit set, 1/x = mant_o * 2^-shift_o
    output logic [ShiftWidth-1:0] shift_o,
    output tag_t                  tag_o
);

  // x_i = 0 gives mant_o all ones and shift_o zero.
  localparam int unsigned TableBits = 8;
  localparam int unsigned SeedWidth = TableBits + 3;  // seed in [1, 2), unsigned 1.10
  localparam int unsigned NormWidth = MantWidth + 4;  // normalized x in [0.5, 1)
  localparam int unsigned ProdWidth = NormWidth + SeedWidth;
  localparam int unsigned ErrFrac = MantWidth + 3;  // 2 - x r0, unsigned 1.23
  localparam int unsigned RecipFrac = SeedWidth - 1 + ErrFrac;
  localparam int unsigned LzWidth = $clog2(Width);

  typedef logic [SeedWidth-1:0] seed_t;

  // SEED TABLE
  // Entry i is 1/m at the centre of the bin 0.5 (1 + i/256) to 0.5 (1 + (i+1)/256).
  function automatic seed_t seed_entry(int unsigned index);
    real centre;
    centre = 1.0 + (real'(index) + 0.5) / real'(2 ** TableBits);
    return seed_t'($rtoi(2.0 ** SeedWidth / centre + 0.5));
  endfunction

  seed_t seed_table[2**TableBits];

  for (genvar i = 0; i < 2 ** TableBits; i++) begin : g_table
    assign seed_table[i] = seed_entry(i);
  end

  // LEADING ZEROS
  function automatic logic [LzWidth-1:0] leading_zeros(logic [Width-1:0] value);
    for (int i = Width - 1; i >= 0; i--) begin
      if (value[i]) return LzWidth'(Width - 1 - i);
    end
    return '0;
  endfunction
  logic  [          Width-1:0] x_q;
  logic  [        LzWidth-1:0] lz_q;
  logic  [                3:0] zero_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [          Width-1:0] shifted;  // bits below the normalized width are dropped
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [      NormWidth-1:0] norm;
  logic  [      NormWidth-1:0] norm_q;
  logic  [                3:0] pow2_q;
  logic  [     ShiftWidth-1:0] shift_q                                                 [4];
  logic  [      NormWidth-1:0] norm_top_q;
  seed_t                       seed_q                                                  [2];
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [      ProdWidth-1:0] prod;  // low bits fall below the 1.23 cut
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [          ErrFrac:0] prod_q;
  logic  [          ErrFrac:0] err;
  logic  [SeedWidth+ErrFrac:0] recip_q;
  logic  [        MantWidth:0] rounded;

  always_ff @(posedge clk_i) begin
    x_q  <= x_i;
    lz_q <= leading_zeros(x_i);
  end

  // NORMALIZE
  assign shifted = x_q << lz_q;

  if (NormWidth <= Width) begin : g_cut
    assign norm = shifted[Width-1-:NormWidth];
  end else begin : g_pad
    assign norm = {shifted, (NormWidth - Width)'(0)};
  end

  always_ff @(posedge clk_i) begin
    norm_q     <= norm;
    pow2_q[0]  <= ((x_q & (x_q - 1'b1)) == '0);
    shift_q[0] <= ShiftWidth'(MantWidth - 1 + Width) - ShiftWidth'(lz_q);
    zero_q[0]  <= (x_q == '0);
  end

  // TABLE SEED
  always_ff @(posedge clk_i) begin
    seed_q[0]  <= seed_table[norm_q[NormWidth-2-:TableBits]];
    norm_top_q <= norm_q;
    pow2_q[1]  <= pow2_q[0];
    shift_q[1] <= shift_q[0];
    zero_q[1]  <= zero_q[0];
  end

  // NEWTON STEP
  // r1 = r0 (2 - x r0), with x r0 cut to ErrFrac fraction bits. The product
  // lies within 2^-9 of one, so 2 - x r0 is its two's complement in 1.23.
  assign prod = ProdWidth'(norm_top_q) * ProdWidth'(seed_q[0]);

  always_ff @(posedge clk_i) begin
    prod_q     <= prod[ProdWidth-1-:(ErrFrac+1)];
    seed_q[1]  <= seed_q[0];
    pow2_q[2]  <= pow2_q[1];
    shift_q[2] <= shift_q[1];
    zero_q[2]  <= zero_q[1];
  end

  assign err = -prod_q;

  always_ff @(posedge clk_i) begin
    recip_q    <= (SeedWidth + ErrFrac + 1)'(seed_q[1]) * (SeedWidth + ErrFrac + 1)'(err);
    pow2_q[3]  <= pow2_q[2];
    zero_q[3]  <= zero_q[2];
    shift_q[3] <= shift_q[2];
  end

  // ROUND
  localparam int unsigned DropBits = RecipFrac - MantWidth + 1;

  assign rounded = (MantWidth + 1)'((recip_q + (1 << (DropBits - 1))) >> DropBits);

  always_ff @(posedge clk_i) begin
    if (zero_q[3]) begin
      mant_o  <= '1;
      shift_o <= '0;
    end else if (pow2_q[3]) begin
      mant_o  <= {1'b1, (MantWidth - 1)'(0)};
      shift_o <= shift_q[3] - 1'b1;
    end else begin
      mant_o  <= rounded[MantWidth] ? '1 : rounded[MantWidth-1:0];
      shift_o <= shift_q[3];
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
