// Correlation power, window normalization and threshold test, pipelined.
module eu_det_metric
  import eu_pkg::*;
  import eu_det_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    input  logic       [15:0]                theta_i,  // unsigned 0.16
    input  logic       [ 1:0][ErefWidth-1:0] eref_i,   // reference energy, preamble and postamble
    input  logic                             valid_i,
    input  cplx_corr_t                       corr_i,
    input  det_tag_t                         tag_i,
    output logic                             valid_o,
    output cplx_corr_t                       corr_o,
    output det_tag_t                         tag_o,
    output logic                             cross_o,  // |c|^2 >= theta E_x E_ref
    output det_float_t                       power_o,  // |c|^2
    output det_float_t                       norm_o    // E_x E_ref
);

  localparam int unsigned Stages = 6;
  localparam int unsigned MagWidth = CorrWidth;

  typedef struct packed {
    cplx_corr_t corr;
    det_tag_t   tag;
  } carry_t;

  logic   [Stages-1:0] valid_q;
  carry_t              carry_q [Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    carry_q[0] <= '{corr: corr_i, tag: tag_i};
    for (int stage = 1; stage < Stages; stage++) begin
      carry_q[stage] <= carry_q[stage-1];
    end
  end

  // STAGE 1 MAGNITUDES
  logic       [MagWidth-1:0] mag_re_q;
  logic       [MagWidth-1:0] mag_im_q;
  det_float_t                ex_q1;
  det_float_t                eref_q1;
  logic                      ex_zero_q1;

  always_ff @(posedge clk_i) begin
    mag_re_q   <= corr_i.re[CorrWidth-1] ? MagWidth'(-corr_i.re) : MagWidth'(corr_i.re);
    mag_im_q   <= corr_i.im[CorrWidth-1] ? MagWidth'(-corr_i.im) : MagWidth'(corr_i.im);
    ex_q1      <= to_float(48'(tag_i.ex));
    eref_q1    <= to_float(48'(eref_i[tag_i.post]));
    ex_zero_q1 <= (tag_i.ex == '0);
  end

  // STAGE 2 POWER PRESCALE
  // Both parts are shifted by the same amount so the larger fits 17 bits. The
  // leading one of the two parts ORed together is that of the larger part, so
  // no magnitude compare is needed.
  logic       [16:0] part_re_q;
  logic       [16:0] part_im_q;
  logic       [ 6:0] power_shift_q;
  det_float_t        ex_q2;
  det_float_t        eref_q2;
  logic              ex_zero_q2;

  always_ff @(posedge clk_i) begin
    logic [MagWidth-1:0] either;
    int                  bits;
    int                  shift;
    either = mag_re_q | mag_im_q;
    bits   = 0;
    for (int i = 0; i < MagWidth; i++) begin
      if (either[i]) begin
        bits = i + 1;
      end
    end
    shift = (bits > 17) ? bits - 17 : 0;
    part_re_q     <= 17'(mag_re_q >> shift);
    part_im_q     <= 17'(mag_im_q >> shift);
    power_shift_q <= 7'(2 * shift);
    ex_q2         <= ex_q1;
    eref_q2       <= eref_q1;
    ex_zero_q2    <= ex_zero_q1;
  end

  // STAGE 3 SQUARES AND NORMALIZER PRODUCT
  logic        [        33:0] square_re_q;
  logic        [        33:0] square_im_q;
  logic        [        31:0] norm_product_q;
  logic signed [ExpWidth-1:0] norm_exp_q;
  logic                       norm_zero_q;
  logic        [         6:0] power_shift_q3;

  always_ff @(posedge clk_i) begin
    square_re_q    <= part_re_q * part_re_q;
    square_im_q    <= part_im_q * part_im_q;
    norm_product_q <= ex_q2.man * eref_q2.man;
    norm_exp_q     <= ex_q2.exp + eref_q2.exp;
    norm_zero_q    <= ex_q2.zero || eref_q2.zero || ex_zero_q2;
    power_shift_q3 <= power_shift_q;
  end

  // STAGE 4 POWER AND NORMALIZER
  logic       [34:0] power_sum_q;
  logic       [ 6:0] power_shift_q4;
  det_float_t        norm_q4;
  det_float_t        theta_float;

  // The threshold holds for a whole mode, so its conversion is registered off the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_float <= '0;
    end else begin
      theta_float <= to_float(48'(theta_i));
    end
  end

  always_ff @(posedge clk_i) begin
    power_sum_q    <= 35'(square_re_q) + 35'(square_im_q);
    power_shift_q4 <= power_shift_q3;
    norm_q4        <= product_float(norm_product_q, norm_exp_q, norm_zero_q);
  end

  // STAGE 5 THRESHOLD PRODUCT
  det_float_t                 power_q5;
  det_float_t                 norm_q5;
  logic        [        31:0] limit_product_q;
  logic signed [ExpWidth-1:0] limit_exp_q;
  logic                       limit_zero_q;

  always_ff @(posedge clk_i) begin
    det_float_t power;
    power     = to_float(48'(power_sum_q));
    power.exp = power.exp + ExpWidth'(power_shift_q4);
    power_q5        <= power;
    norm_q5         <= norm_q4;
    limit_product_q <= norm_q4.man * theta_float.man;
    limit_exp_q     <= norm_q4.exp + theta_float.exp - ExpWidth'(16);
    limit_zero_q    <= norm_q4.zero || theta_float.zero;
  end

  // STAGE 6 COMPARE
  always_ff @(posedge clk_i) begin
    cross_o <= !norm_q5.zero && float_ge(
        power_q5, product_float(limit_product_q, limit_exp_q, limit_zero_q)
    );
    power_o <= power_q5;
    norm_o <= norm_q5;
  end

  assign valid_o = valid_q[Stages-1];
  assign corr_o  = carry_q[Stages-1].corr;
  assign tag_o   = carry_q[Stages-1].tag;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [3:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (flush_i) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 4'(valid_i) - 4'(valid_o);
    end
  end

  in_flight_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(in_flight_q) <= Stages)
  else $error("eu_det_metric: more results in flight than stages");

  in_flight_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(in_flight_q) == $countones(valid_q))
  else $error("eu_det_metric: a result was lost or repeated in the pipeline");

  valid_after_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $past(valid_i, Stages))
  else $error("eu_det_metric: result without an input");

  fields_carried :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> tag_o == $past(
      tag_i, Stages
  ) && corr_o == $past(
      corr_i, Stages
  ))
  else $error("eu_det_metric: tag or correlation out of step with the result");

  power_zero_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> power_o.zero == (corr_o.re == '0 && corr_o.im == '0))
  else $error("eu_det_metric: power zero flag disagrees with the correlation");

  floats_normalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> (power_o.zero || power_o.man[15]) && (norm_o.zero || norm_o.man[15]))
  else $error("eu_det_metric: unnormalized power or normalizer");

  cross_needs_norm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && cross_o |-> !norm_o.zero)
  else $error("eu_det_metric: crossing against a zero normalizer");
`endif

endmodule
