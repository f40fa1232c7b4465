// Doppler scale, resampler and carrier steps of one packet from its peak times.
module eu_doppler_est
  import eu_pkg::*;
  import eu_job_seq_pkg::read_below_zero;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  time_t              t_pre_i,
    input  time_t              t_post_i,
    input  eu_mode_t           mode_i,
    input  logic        [ 7:0] margin_i,       // frames the filter reads past an output
    input  logic        [ 7:0] back_i,         // frames the filter reads below an output
    input  logic        [35:0] ratio_base_i,   // scale the peak times were measured at, 4.32
    input  logic        [15:0] span_i,         // outputs read from t_post on, 0 for none
    input  logic        [15:0] lead_i,         // outputs read ahead of t_pre, 0 for none
    output logic               busy_o,
    output logic               done_o,
    output logic               valid_o,        // interval gave a usable scale
    output logic        [35:0] ratio_o,
    output logic        [35:0] rs_step_o,
    output logic signed [31:0] cd_step_in_o,
    output logic signed [31:0] cd_step_out_o,
    output time_t              t_pre_o,        // sweep-corrected
    output time_t              t_post_o,
    output logic        [79:0] rs_start_o,
    output logic        [63:0] blk_step_o,     // input advance per block, 2^-32 frames
    output frame_idx_t         claim_end_o,
    output frame_idx_t         lead_start_o    // floor(t_pre - lead ratio), sweep-corrected
);

  localparam int unsigned MulWidth = 40;
  localparam int unsigned ProdWidth = 2 * MulWidth;
  localparam int unsigned WideWidth = 80;
  localparam int unsigned HalfWidth = WideWidth / 2;
  localparam logic [35:0] RatioOne = 36'h1_0000_0000;

  typedef enum logic [4:0] {
    StIdle,
    StInterval,
    StCheck,
    StDivide,
    StInverse,
    StFcFb,
    StCarrierOut,
    StCarrierIn,
    StSweep,
    StSweepApply,
    StStart,
    StStartLow,
    StStartHigh,
    StBlock,
    StCount,
    StLast,
    StLastLow,
    StLastHigh,
    StClaimEnd,
    StSpan,
    StSpanLow,
    StSpanHigh,
    StSpanEnd,
    StSpanMax,
    StLead,
    StLeadLow,
    StLeadHigh,
    StLeadCheck
  } state_e;

  state_e                      state;

  // CAPTURED INPUTS
  time_t                       t_pre;
  time_t                       t_post;
  logic        [         23:0] l_nom;
  logic        [          1:0] osr_log2;
  logic        [         31:0] nco_word;
  logic        [          6:0] cic_ratio;
  logic signed [         31:0] sweep_delay;
  logic        [         13:0] block_len;  // N + Lg, output samples
  logic        [         15:0] nblk;
  logic signed [         26:0] first_offset;  // d0 - OSR Lpc, fb samples
  logic        [          7:0] margin;
  logic        [          7:0] back;
  logic        [         35:0] ratio_base;
  logic        [         15:0] span;
  logic        [         15:0] lead;

  // INTERMEDIATE RESULTS
  logic        [         56:0] interval;  // t_post - t_pre, sign in the top bit
  logic                        a_negative;
  logic        [         35:0] a_magnitude;
  logic                        turn_negative;  // sign of 1/(1+a) - 1
  logic        [         35:0] turn_magnitude;
  logic                        residual_negative;  // sign of the scale left in the times
  logic        [         35:0] residual_magnitude;
  logic        [         35:0] sweep_shift;  // |sweep_delay a|, 1/256 samples
  logic                        sweep_negative;
  logic        [WideWidth-1:0] add_a;
  logic        [WideWidth-1:0] add_b;
  frame_idx_t                  block_end;  // claim end of the blocks alone
  logic                        add_carry_in;
  logic                        add_carry;
  logic        [HalfWidth-1:0] add_low;

  // DIVIDER
  localparam int unsigned NumWidth = 64;
  localparam int unsigned DenWidth = 32;
  localparam int unsigned QuoWidth = 36;

  logic                div_start;
  logic                div_inverse;  // second division, 256 L_nom / M
  logic [NumWidth-1:0] div_num;
  logic [DenWidth-1:0] div_den;
  logic                div_busy;
  logic                div_done;
  logic [QuoWidth-1:0] div_quo;
  logic [DenWidth-1:0] div_rem;
  logic                div_zero;

  eu_div #(
      .NumWidth(NumWidth),
      .DenWidth(DenWidth),
      .QuoWidth(QuoWidth)
  ) u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .num_i     (div_num),
      .den_i     (div_den),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .quo_o     (div_quo),
      .rem_o     (div_rem),
      .div_zero_o(div_zero)
  );

  // Half the divisor in the empty low bits makes each quotient round to nearest.
  assign div_num = div_inverse ? {l_nom, 9'd0, interval[31:1]}
                               : NumWidth'({interval[31:0], 1'b0, l_nom[23:1]});
  assign div_den = div_inverse ? interval[31:0] : DenWidth'(l_nom);

  // MULTIPLIER
  logic                 mul_start;
  logic [ MulWidth-1:0] mul_a;
  logic [ MulWidth-1:0] mul_b;
  logic                 mul_busy;
  logic                 mul_done;
  logic [ProdWidth-1:0] mul_prod;

  eu_mul_serial #(
      .AWidth    (MulWidth),
      .BWidth    (MulWidth),
      .DigitWidth(8)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(mul_start),
      .a_i    (mul_a),
      .b_i    (mul_b),
      .busy_o (mul_busy),
      .done_o (mul_done),
      .prod_o (mul_prod)
  );

  // ROUNDED CARRIER STEPS
  logic [ProdWidth-1:0] carrier_out_prod;
  logic [         31:0] carrier_in_mag;
  logic [         31:0] carrier_out_mag;

  assign carrier_out_prod = mul_prod << osr_log2;
  assign carrier_in_mag   = mul_prod[63:32] + 32'(mul_prod[31]);
  assign carrier_out_mag  = carrier_out_prod[63:32] + 32'(carrier_out_prod[31]);

  // SEQUENCE
  // The claim end goes on to the lead of the preamble span or to the done, straight away
  // without a postamble span and after the span maximum with one.
  logic lead_next;

  assign lead_next = (state == StClaimEnd && span == '0) || state == StSpanMax;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state              <= StIdle;
      t_pre              <= '0;
      t_post             <= '0;
      l_nom              <= '0;
      osr_log2           <= '0;
      nco_word           <= '0;
      cic_ratio          <= '0;
      sweep_delay        <= '0;
      block_len          <= '0;
      nblk               <= '0;
      first_offset       <= '0;
      margin             <= '0;
      back               <= '0;
      ratio_base         <= '0;
      span               <= '0;
      lead               <= '0;
      interval           <= '0;
      a_negative         <= 1'b0;
      a_magnitude        <= '0;
      turn_negative      <= 1'b0;
      turn_magnitude     <= '0;
      residual_negative  <= 1'b0;
      residual_magnitude <= '0;
      div_inverse        <= 1'b0;
      sweep_shift        <= '0;
      sweep_negative     <= 1'b0;
      add_a              <= '0;
      add_b              <= '0;
      block_end          <= '0;
      add_carry_in       <= 1'b0;
      add_carry          <= 1'b0;
      add_low            <= '0;
      div_start          <= 1'b0;
      mul_start          <= 1'b0;
      mul_a              <= '0;
      mul_b              <= '0;
      done_o             <= 1'b0;
      valid_o            <= 1'b0;
      ratio_o            <= '0;
      rs_step_o          <= '0;
      cd_step_in_o       <= '0;
      cd_step_out_o      <= '0;
      t_pre_o            <= '0;
      t_post_o           <= '0;
      rs_start_o         <= '0;
      blk_step_o         <= '0;
      claim_end_o        <= '0;
      lead_start_o       <= '0;
    end else begin
      div_start <= 1'b0;
      mul_start <= 1'b0;
      done_o    <= 1'b0;

      unique case (state)
        StIdle: begin
          if (start_i) begin
            t_pre        <= t_pre_i;
            t_post       <= t_post_i;
            l_nom        <= mode_i.l_nom;
            osr_log2     <= mode_i.osr_log2;
            nco_word     <= mode_i.nco_word;
            cic_ratio    <= mode_i.cic_ratio;
            sweep_delay  <= mode_i.sweep_delay;
            block_len    <= 14'((32'd1 << mode_i.n_log2) + 32'(mode_i.lg));
            nblk         <= mode_i.nblk;
            first_offset <= 27'(mode_i.d0) - (27'(mode_i.lpc) << mode_i.osr_log2);
            margin       <= margin_i;
            back         <= back_i;
            ratio_base   <= ratio_base_i;
            span         <= span_i;
            lead         <= lead_i;
            state        <= StInterval;
          end
        end

        StInterval: begin
          interval <= {1'b0, t_post} - {1'b0, t_pre};
          t_pre_o  <= t_pre;
          t_post_o <= t_post;
          state    <= StCheck;
        end

        // A usable interval is below 2^31 and gives a ratio from 1/2 to 2.
        StCheck: begin
          if (!interval[56] && interval[55:31] == '0
              && {2'b00, interval[30:9]} < l_nom && interval[30:7] >= l_nom) begin
            div_start <= 1'b1;
            state     <= StDivide;
          end else begin
            valid_o       <= 1'b0;
            ratio_o       <= '0;
            rs_step_o     <= '0;
            cd_step_in_o  <= '0;
            cd_step_out_o <= '0;
            rs_start_o    <= '0;
            blk_step_o    <= '0;
            claim_end_o   <= t_post[TimeWidth-1:TimeFracWidth] + FrameIdxWidth'(margin) + 1'b1;
            done_o        <= 1'b1;
            state         <= StIdle;
          end
        end

        StDivide: begin
          if (div_done) begin
            ratio_o <= div_quo;
            rs_step_o <= div_quo << osr_log2;
            a_negative <= (div_quo < RatioOne);
            a_magnitude <= (div_quo < RatioOne) ? RatioOne - div_quo : div_quo - RatioOne;
            residual_negative <= (div_quo < ratio_base);
            residual_magnitude <= (div_quo < ratio_base) ? ratio_base - div_quo
                                                         : div_quo - ratio_base;
            div_inverse <= 1'b1;
            div_start <= 1'b1;
            state <= StInverse;
          end
        end

        StInverse: begin
          if (div_done) begin
            div_inverse    <= 1'b0;
            turn_negative  <= (div_quo < RatioOne);
            turn_magnitude <= (div_quo < RatioOne) ? RatioOne - div_quo : div_quo - RatioOne;
            mul_a          <= MulWidth'(nco_word);
            mul_b          <= MulWidth'(cic_ratio);
            mul_start      <= 1'b1;
            state          <= StFcFb;
          end
        end

        // fc/fb is nco_word 2R / 2^32, unsigned 8.32, and stays in mul_a
        StFcFb: begin
          if (mul_done) begin
            mul_a     <= {mul_prod[38:0], 1'b0};
            mul_b     <= MulWidth'(a_magnitude);
            mul_start <= 1'b1;
            state     <= StCarrierOut;
          end
        end

        // Phase steps wrap modulo one cycle, which a phase accumulator does anyway.
        // cd_step_out is -a OSR fc/fb.
        StCarrierOut: begin
          if (mul_done) begin
            cd_step_out_o <= carrier_out_mag;
            mul_b         <= MulWidth'(turn_magnitude);
            mul_start     <= 1'b1;
            state         <= StCarrierIn;
          end
        end

        // cd_step_in is (1/(1+a) - 1) fc/fb. Each step takes its sign while the
        // next product runs.
        StCarrierIn: begin
          if (mul_start && !a_negative) begin
            cd_step_out_o <= -cd_step_out_o;
          end
          if (mul_done) begin
            cd_step_in_o <= carrier_in_mag;
            mul_a        <= sweep_delay[31] ? -MulWidth'(sweep_delay) : MulWidth'(sweep_delay);
            mul_b        <= MulWidth'(residual_magnitude);
            mul_start    <= 1'b1;
            state        <= StSweep;
          end
        end

        StSweep: begin
          if (mul_start && turn_negative) begin
            cd_step_in_o <= -cd_step_in_o;
          end
          if (mul_done) begin
            sweep_shift    <= mul_prod[67:32] + 36'(mul_prod[31]);
            sweep_negative <= sweep_delay[31] ^ residual_negative;
            state          <= StSweepApply;
          end
        end

        // t_corr = t - sweep_delay (ratio - ratio_base)
        StSweepApply: begin
          if (sweep_negative) begin
            t_pre_o  <= t_pre + TimeWidth'(sweep_shift);
            t_post_o <= t_post + TimeWidth'(sweep_shift);
          end else begin
            t_pre_o  <= t_pre - TimeWidth'(sweep_shift);
            t_post_o <= t_post - TimeWidth'(sweep_shift);
          end
          mul_a     <= first_offset[26] ? -MulWidth'(first_offset) : MulWidth'(first_offset);
          mul_b     <= MulWidth'(ratio_o);
          mul_start <= 1'b1;
          state     <= StStart;
        end

        // rs_start = t_pre_corr + (d0 - OSR Lpc) ratio, split over two adds
        StStart: begin
          lead_start_o <= t_pre_o[TimeWidth-1:TimeFracWidth];
          if (mul_done) begin
            add_a        <= {t_pre_o, 24'd0};
            add_b        <= first_offset[26] ? ~mul_prod : mul_prod;
            add_carry_in <= first_offset[26];
            state        <= StStartLow;
          end
        end

        StStartLow: begin
          {add_carry, add_low} <= {1'b0, add_a[HalfWidth-1:0]} + {1'b0, add_b[HalfWidth-1:0]}
                                  + (HalfWidth + 1)'(add_carry_in);
          state <= StStartHigh;
        end

        StStartHigh: begin
          rs_start_o <= {
            add_a[WideWidth-1:HalfWidth] + add_b[WideWidth-1:HalfWidth] + HalfWidth'(add_carry),
            add_low
          };
          mul_a <= MulWidth'(rs_step_o);
          mul_b <= MulWidth'(block_len);
          mul_start <= 1'b1;
          state <= StBlock;
        end

        StBlock: begin
          if (mul_done) begin
            blk_step_o <= mul_prod[63:0];
            mul_a      <= MulWidth'(block_len);
            mul_b      <= MulWidth'(nblk);
            mul_start  <= 1'b1;
            state      <= StCount;
          end
        end

        StCount: begin
          if (mul_done) begin
            mul_a     <= MulWidth'(rs_step_o);
            mul_b     <= (mul_prod[29:0] == '0) ? '0 : MulWidth'(mul_prod[29:0] - 1'b1);
            mul_start <= 1'b1;
            state     <= StLast;
          end
        end

        StLast: begin
          if (mul_done) begin
            add_a        <= rs_start_o;
            add_b        <= mul_prod;
            add_carry_in <= 1'b0;
            state        <= StLastLow;
          end
        end

        StLastLow: begin
          {add_carry, add_low} <= {1'b0, add_a[HalfWidth-1:0]} + {1'b0, add_b[HalfWidth-1:0]}
                                  + (HalfWidth + 1)'(add_carry_in);
          state <= StLastHigh;
        end

        StLastHigh: begin
          add_a <= {
            add_a[WideWidth-1:HalfWidth] + add_b[WideWidth-1:HalfWidth] + HalfWidth'(add_carry),
            add_low
          };
          state <= StClaimEnd;
        end

        StClaimEnd: begin
          claim_end_o <= add_a[WideWidth-1:32] + FrameIdxWidth'(margin) + 1'b1;
          block_end   <= add_a[WideWidth-1:32] + FrameIdxWidth'(margin) + 1'b1;
          mul_b       <= MulWidth'(ratio_o);
          if (span != '0) begin
            mul_a     <= MulWidth'(span);
            mul_start <= 1'b1;
            state     <= StSpan;
          end
        end

        // The postamble span read by the refinement pass usually ends after the last block.
        StSpan: begin
          if (mul_done) begin
            add_a        <= {t_post_o, 24'd0};
            add_b        <= mul_prod;
            add_carry_in <= 1'b0;
            state        <= StSpanLow;
          end
        end

        StSpanLow: begin
          {add_carry, add_low} <= {1'b0, add_a[HalfWidth-1:0]} + {1'b0, add_b[HalfWidth-1:0]}
                                  + (HalfWidth + 1)'(add_carry_in);
          state <= StSpanHigh;
        end

        StSpanHigh: begin
          add_a <= {
            add_a[WideWidth-1:HalfWidth] + add_b[WideWidth-1:HalfWidth] + HalfWidth'(add_carry),
            add_low
          };
          state <= StSpanEnd;
        end

        StSpanEnd: begin
          add_b[FrameIdxWidth-1:0] <= add_a[WideWidth-1:32] + FrameIdxWidth'(margin) + 1'b1;
          state <= StSpanMax;
        end

        StSpanMax: begin
          if (add_b[FrameIdxWidth-1:0] > claim_end_o) begin
            claim_end_o <= add_b[FrameIdxWidth-1:0];
          end
        end

        // Start of the preamble span, t_pre - lead ratio. A result below frame 0 wraps, and
        // the caller reads the top bit as negative.
        StLead: begin
          if (mul_done) begin
            add_a        <= {t_pre_o, 24'd0};
            add_b        <= ~mul_prod;
            add_carry_in <= 1'b1;
            state        <= StLeadLow;
          end
        end

        StLeadLow: begin
          {add_carry, add_low} <= {1'b0, add_a[HalfWidth-1:0]} + {1'b0, add_b[HalfWidth-1:0]}
                                  + (HalfWidth + 1)'(add_carry_in);
          state <= StLeadHigh;
        end

        StLeadHigh: begin
          lead_start_o <= {
            add_a[WideWidth-1:HalfWidth] + add_b[WideWidth-1:HalfWidth] + HalfWidth'(add_carry),
            add_low[HalfWidth-1:32]
          };
          state <= StLeadCheck;
        end

        // A span that would read below frame 0 is skipped, and the claim then ends with the
        // blocks.
        StLeadCheck: begin
          if (read_below_zero(lead_start_o, FrameIdxWidth'(back))) begin
            claim_end_o <= block_end;
          end
          valid_o <= 1'b1;
          done_o  <= 1'b1;
          state   <= StIdle;
        end

        default: state <= StIdle;
      endcase

      // LEAD OR FINISH
      if (lead_next) begin
        if (lead != '0) begin
          mul_a     <= MulWidth'(lead);
          mul_start <= 1'b1;
          state     <= StLead;
        end else begin
          valid_o <= 1'b1;
          done_o  <= 1'b1;
          state   <= StIdle;
        end
      end
    end
  end

  assign busy_o = (state != StIdle);

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state == StIdle);
  ratio_below_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    div_done && state == StDivide |-> div_quo < 36'h2_0000_0000);
`endif

endmodule
