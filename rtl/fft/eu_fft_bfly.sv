// Radix-4 and twin radix-2 butterfly with twiddle multiply and block scaling.
module eu_fft_bfly #(
    parameter int unsigned RowWidth = 11,
    localparam int unsigned Lanes = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // issue, in step with the RAM read address
    input logic                                  valid_i,
    input logic        [Lanes-1:0][         1:0] rd_bank_i,     // bank of each operand
    input logic        [Lanes-1:0][RowWidth-1:0] wr_row_i,      // row of each result
    input logic        [Lanes-1:0][         1:0] wr_lane_i,     // result lane for each bank
    input logic                                  wr_scratch_i,
    input logic signed [      4:0]               shift_i,       // -14 to 3
    input logic                                  radix2_i,
    input logic                                  inverse_i,
    input logic        [Lanes-2:0][        12:0] tw_exp_i,

    // read data of the source buffer, one cycle after issue
    input eu_pkg::cplx18_t [Lanes-1:0] bank_rdata_i,

    // write, in bank order
    output logic                                      wr_valid_o,
    output logic                                      wr_scratch_o,
    output logic            [Lanes-1:0][RowWidth-1:0] wr_row_o,
    output eu_pkg::cplx18_t [Lanes-1:0]               wr_data_o,

    input  logic        max_clear_i,
    output logic [18:0] max_o,        // largest |x| estimate written
    output logic        busy_o
);

  import eu_pkg::cplx18_t;

  localparam int unsigned SumWidth = 19;
  localparam int unsigned BflyWidth = 20;
  localparam int unsigned ProdWidth = 40;
  localparam int unsigned TwFrac = 16;
  localparam int signed DataMax = (1 << 17) - 1;

  typedef struct packed {
    logic                           scratch;
    logic signed [4:0]              shift;
    logic [Lanes-1:0][RowWidth-1:0] row;
    logic [Lanes-1:0][1:0]          lane;
  } ctrl_t;

  typedef struct packed {
    logic signed [SumWidth-1:0] re;
    logic signed [SumWidth-1:0] im;
  } sum_t;

  typedef struct packed {
    logic signed [BflyWidth-1:0] re;
    logic signed [BflyWidth-1:0] im;
  } bfly_t;

  typedef struct packed {
    logic signed [ProdWidth-1:0] rr;
    logic signed [ProdWidth-1:0] ii;
    logic signed [ProdWidth-1:0] ri;
    logic signed [ProdWidth-1:0] ir;
  } prod_t;

  typedef struct packed {
    logic signed [ProdWidth-1:0] re;
    logic signed [ProdWidth-1:0] im;
  } acc_t;

  // STAGE VALIDS
  logic valid_r;
  logic valid_x;
  logic valid_b1;
  logic valid_b2;
  logic valid_m1;
  logic valid_m2;
  logic valid_e1;
  logic valid_e2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_r    <= 1'b0;
      valid_x    <= 1'b0;
      valid_b1   <= 1'b0;
      valid_b2   <= 1'b0;
      valid_m1   <= 1'b0;
      valid_m2   <= 1'b0;
      wr_valid_o <= 1'b0;
      valid_e1   <= 1'b0;
      valid_e2   <= 1'b0;
    end else begin
      valid_r    <= valid_i;
      valid_x    <= valid_r;
      valid_b1   <= valid_x;
      valid_b2   <= valid_b1;
      valid_m1   <= valid_b2;
      valid_m2   <= valid_m1;
      wr_valid_o <= valid_m2;
      valid_e1   <= wr_valid_o;
      valid_e2   <= valid_e1;
    end
  end

  assign busy_o = valid_r || valid_x || valid_b1 || valid_b2 || valid_m1 || valid_m2
                  || wr_valid_o || valid_e1 || valid_e2;

  // CONTROL PIPELINE
  ctrl_t                  ctrl_r;
  ctrl_t                  ctrl_x;
  ctrl_t                  ctrl_b1;
  ctrl_t                  ctrl_b2;
  ctrl_t                  ctrl_m1;
  ctrl_t                  ctrl_m2;
  logic  [Lanes-1:0][1:0] rd_bank_r;
  logic  [      2:0]      radix2_pipe;  // R, X and B1
  logic  [      2:0]      inverse_pipe;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      ctrl_r.scratch  <= wr_scratch_i;
      ctrl_r.shift    <= shift_i;
      radix2_pipe[0]  <= radix2_i;
      inverse_pipe[0] <= inverse_i;
      ctrl_r.row      <= wr_row_i;
      ctrl_r.lane     <= wr_lane_i;
      rd_bank_r       <= rd_bank_i;
    end
    if (valid_r) begin
      ctrl_x          <= ctrl_r;
      radix2_pipe[1]  <= radix2_pipe[0];
      inverse_pipe[1] <= inverse_pipe[0];
    end
    if (valid_x) begin
      ctrl_b1         <= ctrl_x;
      radix2_pipe[2]  <= radix2_pipe[1];
      inverse_pipe[2] <= inverse_pipe[1];
    end
    if (valid_b1) begin
      ctrl_b2 <= ctrl_b1;
    end
    if (valid_b2) begin
      ctrl_m1 <= ctrl_b2;
    end
    if (valid_m1) begin
      ctrl_m2 <= ctrl_m1;
    end
  end

  // OPERANDS
  cplx18_t [Lanes-1:0] operand;

  always_ff @(posedge clk_i) begin
    if (valid_r) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        operand[lane] <= bank_rdata_i[rd_bank_r[lane]];
      end
    end
  end

  // FIRST ADD STAGE
  sum_t [Lanes-1:0] sum;

  always_ff @(posedge clk_i) begin
    if (valid_x) begin
      sum[0].re <= SumWidth'(operand[0].re) + SumWidth'(operand[2].re);
      sum[0].im <= SumWidth'(operand[0].im) + SumWidth'(operand[2].im);
      sum[1].re <= SumWidth'(operand[0].re) - SumWidth'(operand[2].re);
      sum[1].im <= SumWidth'(operand[0].im) - SumWidth'(operand[2].im);
      sum[2].re <= SumWidth'(operand[1].re) + SumWidth'(operand[3].re);
      sum[2].im <= SumWidth'(operand[1].im) + SumWidth'(operand[3].im);
      sum[3].re <= SumWidth'(operand[1].re) - SumWidth'(operand[3].re);
      sum[3].im <= SumWidth'(operand[1].im) - SumWidth'(operand[3].im);
    end
  end

  // SECOND ADD STAGE
  // In radix-2 mode the first stage already holds both butterflies.
  bfly_t [Lanes-1:0] bfly;

  always_ff @(posedge clk_i) begin
    if (valid_b1) begin
      if (radix2_pipe[2]) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          bfly[lane].re <= BflyWidth'(sum[lane].re);
          bfly[lane].im <= BflyWidth'(sum[lane].im);
        end
      end else begin
        bfly[0].re <= BflyWidth'(sum[0].re) + BflyWidth'(sum[2].re);
        bfly[0].im <= BflyWidth'(sum[0].im) + BflyWidth'(sum[2].im);
        bfly[2].re <= BflyWidth'(sum[0].re) - BflyWidth'(sum[2].re);
        bfly[2].im <= BflyWidth'(sum[0].im) - BflyWidth'(sum[2].im);
        if (inverse_pipe[2]) begin
          bfly[1].re <= BflyWidth'(sum[1].re) - BflyWidth'(sum[3].im);
          bfly[1].im <= BflyWidth'(sum[1].im) + BflyWidth'(sum[3].re);
          bfly[3].re <= BflyWidth'(sum[1].re) + BflyWidth'(sum[3].im);
          bfly[3].im <= BflyWidth'(sum[1].im) - BflyWidth'(sum[3].re);
        end else begin
          bfly[1].re <= BflyWidth'(sum[1].re) + BflyWidth'(sum[3].im);
          bfly[1].im <= BflyWidth'(sum[1].im) - BflyWidth'(sum[3].re);
          bfly[3].re <= BflyWidth'(sum[1].re) - BflyWidth'(sum[3].im);
          bfly[3].im <= BflyWidth'(sum[1].im) + BflyWidth'(sum[3].re);
        end
      end
    end
  end

  // TWIDDLES
  // Valid three cycles after issue; held one more cycle to meet the products.
  cplx18_t [Lanes-2:0] twiddle;
  cplx18_t [Lanes-2:0] twiddle_q;

  eu_fft_twiddle #(
      .Lanes(Lanes - 1)
  ) u_twiddle (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_i),
      .exp_i    (tw_exp_i),
      .inverse_i(inverse_i),
      .twiddle_o(twiddle)
  );

  always_ff @(posedge clk_i) begin
    if (valid_b1) begin
      twiddle_q <= twiddle;
    end
  end

  // PRODUCTS
  // Lane 0 always has a unit twiddle, so it is aligned by a shift instead.
  prod_t [Lanes-1:0] prod;

  always_ff @(posedge clk_i) begin
    if (valid_b2) begin
      prod[0].rr <= ProdWidth'(bfly[0].re) <<< TwFrac;
      prod[0].ii <= '0;
      prod[0].ri <= '0;
      prod[0].ir <= ProdWidth'(bfly[0].im) <<< TwFrac;
      for (int lane = 1; lane < Lanes; lane++) begin
        prod[lane].rr <= ProdWidth'(bfly[lane].re * twiddle_q[lane-1].re);
        prod[lane].ii <= ProdWidth'(bfly[lane].im * twiddle_q[lane-1].im);
        prod[lane].ri <= ProdWidth'(bfly[lane].re * twiddle_q[lane-1].im);
        prod[lane].ir <= ProdWidth'(bfly[lane].im * twiddle_q[lane-1].re);
      end
    end
  end

  // PRODUCT SUMS WITH ROUNDING
  acc_t        [    Lanes-1:0] acc;
  logic signed [ProdWidth-1:0] half;

  assign half = ProdWidth'(1) <<< (TwFrac - 1 + int'(ctrl_m1.shift));

  always_ff @(posedge clk_i) begin
    if (valid_m1) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        acc[lane].re <= prod[lane].rr - prod[lane].ii + half;
        acc[lane].im <= prod[lane].ri + prod[lane].ir + half;
      end
    end
  end

  // SCALE, SATURATE AND ROUTE TO BANKS
  function automatic logic signed [17:0] scale(logic signed [ProdWidth-1:0] value,
                                               logic signed [4:0] shift);
    logic signed [ProdWidth-1:0] shifted;
    shifted = value >>> (TwFrac + int'(shift));
    if (shifted > ProdWidth'(DataMax)) begin
      return 18'(DataMax);
    end else if (shifted < -ProdWidth'(DataMax)) begin
      return -18'(DataMax);
    end
    return shifted[17:0];
  endfunction

  cplx18_t [Lanes-1:0] result;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      result[lane].re = scale(acc[lane].re, ctrl_m2.shift);
      result[lane].im = scale(acc[lane].im, ctrl_m2.shift);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_m2) begin
      wr_scratch_o <= ctrl_m2.scratch;
      for (int bank = 0; bank < Lanes; bank++) begin
        wr_row_o[bank]  <= ctrl_m2.row[ctrl_m2.lane[bank]];
        wr_data_o[bank] <= result[ctrl_m2.lane[bank]];
      end
    end
  end

  // MAGNITUDE TRACKING
  // max(|re|, |im|) + min(|re|, |im|) / 2 never underestimates |x|.
  function automatic logic [18:0] magnitude(cplx18_t value);
    logic [17:0] abs_re;
    logic [17:0] abs_im;
    abs_re = value.re[17] ? 18'(-value.re) : 18'(value.re);
    abs_im = value.im[17] ? 18'(-value.im) : 18'(value.im);
    if (abs_re > abs_im) begin
      return 19'(abs_re) + 19'(abs_im >> 1);
    end
    return 19'(abs_im) + 19'(abs_re >> 1);
  endfunction

  logic [Lanes-1:0][18:0] bank_magnitude;
  logic [     18:0]       group_best;
  logic [     18:0]       group_max;

  always_comb begin
    group_best = bank_magnitude[0];
    for (int bank = 1; bank < Lanes; bank++) begin
      if (bank_magnitude[bank] > group_best) begin
        group_best = bank_magnitude[bank];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_o) begin
      for (int bank = 0; bank < Lanes; bank++) begin
        bank_magnitude[bank] <= magnitude(wr_data_o[bank]);
      end
    end
    if (valid_e1) begin
      group_max <= group_best;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_o <= '0;
    end else if (max_clear_i) begin
      max_o <= '0;
    end else if (valid_e2 && group_max > max_o) begin
      max_o <= group_max;
    end
  end

  // ASSERTIONS
  lane_map_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_i || (wr_lane_i[0] != wr_lane_i[1] && wr_lane_i[0] != wr_lane_i[2]
                   && wr_lane_i[0] != wr_lane_i[3] && wr_lane_i[1] != wr_lane_i[2]
                   && wr_lane_i[1] != wr_lane_i[3] && wr_lane_i[2] != wr_lane_i[3]))
  else $error("eu_fft_bfly two banks take the same result lane");
  clear_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !max_clear_i || !busy_o)
  else $error("eu_fft_bfly maximum cleared with results in flight");

endmodule
