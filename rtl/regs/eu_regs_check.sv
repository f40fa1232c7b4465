// Range-rule checker that runs over the shadow set after a COMMIT write.
module eu_regs_check
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            start_i,
    input  eu_mode_t        mode_i,
    input  logic     [12:0] pilot_count_i,  // one bit wider than mode_i.pilot_count
    input  eu_mode_t        active_i,
    input  logic            ring_busy_i,
    output logic            busy_o,
    output logic            done_o,
    output rule_e           rule_o
);

  // The shadow set is stable from the COMMIT write until done_o, because every
  // APB write takes two access cycles. Later stages read mode_i directly.

  localparam int unsigned NumRules = 1 << $bits(rule_e);
  localparam int unsigned WideWidth = 50;
  localparam logic [WideWidth-1:0] CarrierHalf = WideWidth'(50) << 32;  // 50 * 2^32
  // Four seconds at fb in units of fb samples times R (2 R fb = 384 kS/s).
  localparam logic [31:0] PacketSpanLimit = 32'd768000;
  localparam logic [12:0] RefMinLength = 13'd64;
  localparam logic [12:0] RefMaxLength = 13'(1 << Cfg.RefMaxLog2);
  localparam logic [12:0] PilotMinCount = 13'd32;
  localparam logic [12:0] PilotMaxCount = 13'(1 << Cfg.MaxPilotsLog2);
  // The coarse peak can sit up to this many fb samples off the path it stands for.
  localparam logic [15:0] RefineCoarseError = 16'd32;
  localparam logic [15:0] RefineWinMax = 16'(Cfg.RefineWinMax);
  // Burst rounding, filter guard and the ends of the two spans.
  localparam logic [8:0] RefineRingSlack = 9'd32;
  // Fine-timing lags beyond the window at both spans.
  localparam logic [25:0] RefineSpanLags = 26'd8;
  // d = floor(0.01 L_nom) + 1 as the detector computes it, 0.01 in 2^-20.
  localparam logic [37:0] SpreadFactor = 38'd10486;
  // Samples past d + m + det_hold that a postamble peak can reach: four of the same-path
  // choice, two of a merged peak and one of fine timing at each end. Before d + m it is two
  // and one at each end.
  localparam logic [19:0] LateReach = 20'd8;
  localparam logic [19:0] EarlyReach = 20'd4;

  typedef logic [NumRules-1:0] rule_vec_t;

  logic               stage1_valid_q;
  logic               stage2_valid_q;
  logic               stage3_valid_q;
  rule_vec_t          broken1_q;
  rule_vec_t          broken3_q;
  logic               ring_changed1_q;
  logic               ring_changed2_q;
  logic               ring_changed3_q;

  // STAGE 1: DIRECT RANGE CHECKS
  rule_vec_t          broken1;
  logic        [31:0] subcarriers;
  logic        [31:0] pilot_span;
  logic signed [31:0] comb_first;
  logic signed [31:0] comb_last;
  logic signed [31:0] half_band;
  logic        [31:0] guard_span;
  logic        [31:0] sparsity_four;
  logic        [44:0] ring_mask;
  logic               ring_changed;
  logic        [16:0] refine_min;  // OSR Lg plus the coarse error
  logic        [31:0] sweep_magnitude;
  logic        [25:0] refine_span;
  logic        [ 8:0] refine_slack;
  logic        [37:0] spread_product;
  logic        [19:0] spread;  // d, half the postamble window without its margin
  logic        [19:0] late_reach;  // m + det_hold + 8
  logic        [19:0] early_reach;  // m + 4

  logic        [38:0] nco_ratio_q;  // nco * R
  logic        [16:0] block_len_q;  // N + Lg
  logic        [24:0] packet_len_q;  // L_nom + post_len
  logic        [25:0] refine_span_q;  // L_nom + post_len + 2 W_r + 8
  logic        [ 8:0] refine_slack_q;  // 2 taps and guard
  logic        [31:0] sweep_magnitude_q;
  logic        [19:0] scale_high_q;  // E_hi
  logic        [24:0] scale_span_q;  // L_nom + E_hi
  logic        [20:0] scale_both_q;  // E_hi + E_lo

  always_comb begin
    subcarriers = 32'd1 << mode_i.n_log2;
    pilot_span = 32'(pilot_count_i) << mode_i.pilot_dp_log2;
    comb_first = 32'(mode_i.pilot_k0);
    comb_last = comb_first + $signed((32'(pilot_count_i) - 32'd1) << mode_i.pilot_dp_log2);
    half_band = $signed(subcarriers >> 1);
    guard_span = 32'(mode_i.lg) << mode_i.pilot_dp_log2;
    sparsity_four = 32'(mode_i.s_max) << 2;
    ring_mask = (45'd32 << mode_i.ring_log2) - 45'd1;
    ring_changed  = (mode_i.ring_base != active_i.ring_base)
                  || (mode_i.ring_log2 != active_i.ring_log2);
    refine_min = (17'(mode_i.lg) << mode_i.osr_log2) + 17'(RefineCoarseError);
    sweep_magnitude = mode_i.sweep_delay[31] ? -mode_i.sweep_delay : mode_i.sweep_delay;
    refine_span = 26'(mode_i.l_nom) + 26'(mode_i.post_len) + (26'(mode_i.refine_win) << 1)
                + RefineSpanLags;
    refine_slack = (9'(mode_i.rs_taps) << 1) + RefineRingSlack;
    spread_product = 38'(mode_i.l_nom) * SpreadFactor;
    spread = 20'(spread_product >> 20) + 20'd1;
    late_reach = 20'(mode_i.post_margin) + 20'(mode_i.det_hold) + LateReach;
    early_reach = 20'(mode_i.post_margin) + EarlyReach;

    broken1 = '0;
    broken1[RuleDecimation] = (mode_i.cic_ratio == '0) || (32'(mode_i.cic_ratio) > Cfg.CicMaxRatio);
    broken1[RuleOsr] = (mode_i.osr_log2 != 2'd1) && (mode_i.osr_log2 != 2'd2);
    broken1[RuleSubcarriers] = (32'(mode_i.n_log2) < Cfg.FftMinLog2 + 2)
                             || (32'(mode_i.n_log2) > Cfg.FftMaxLog2);
    broken1[RuleGuard] = mode_i.lpc >= mode_i.lg;
    broken1[RulePilots] = (mode_i.pilot_dp_log2 == '0)
                        || (mode_i.pilot_dp_log2 > 4'd12)
                        || (pilot_count_i < PilotMinCount)
                        || (pilot_count_i > PilotMaxCount)
                        || (pilot_span > subcarriers)
                        || (comb_first < -half_band)
                        || (comb_last >= half_band);
    broken1[RuleSparsity] = (mode_i.s_max == '0)
                          || (32'(mode_i.s_max) > Cfg.MaxPaths)
                          || (sparsity_four > 32'(pilot_count_i));
    broken1[RuleDictionary] = (mode_i.omp_o_log2 > 2'd2)
                            || (4'(mode_i.omp_o_log2) > mode_i.pilot_dp_log2)
                            || (guard_span >= subcarriers);
    broken1[RuleReference] = (mode_i.pre_len < RefMinLength)
                           || (mode_i.pre_len > RefMaxLength)
                           || (mode_i.post_len < RefMinLength)
                           || (mode_i.post_len > RefMaxLength);
    broken1[RuleRing] = (32'(mode_i.ring_log2) < Cfg.RingMinLog2)
                      || (32'(mode_i.ring_log2) > Cfg.RingMaxLog2)
                      || ((45'(mode_i.ring_base) & ring_mask) != '0);
    broken1[RuleCfoGrid] = (mode_i.cfo_count == '0)
                         || (32'(mode_i.cfo_count) > Cfg.MaxCfoCand)
                         || (mode_i.cfo_step > 16'd128)
                         || (32'(mode_i.cfo_refine) > Cfg.MaxCfoRefine);
    broken1[RuleResampler] = (mode_i.rs_taps == '0) || (32'(mode_i.rs_taps) > Cfg.RsTaps);
    broken1[RuleDetector] = (mode_i.det_mask == '0)
                          || (mode_i.det_theta == '0)
                          || (mode_i.det_hold == '0);
    broken1[RuleRefine] = mode_i.refine_enable
                        && ((16'(mode_i.refine_win) > RefineWinMax)
                            || (17'(mode_i.refine_win) < refine_min));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q    <= 1'b0;
      broken1_q         <= '0;
      ring_changed1_q   <= 1'b0;
      nco_ratio_q       <= '0;
      block_len_q       <= '0;
      packet_len_q      <= '0;
      refine_span_q     <= '0;
      refine_slack_q    <= '0;
      sweep_magnitude_q <= '0;
      scale_high_q      <= '0;
      scale_span_q      <= '0;
      scale_both_q      <= '0;
    end else begin
      stage1_valid_q <= start_i;
      if (start_i) begin
        broken1_q         <= broken1;
        ring_changed1_q   <= ring_changed;
        nco_ratio_q       <= 39'(mode_i.nco_word) * 39'(mode_i.cic_ratio);
        block_len_q       <= 17'(subcarriers) + 17'(mode_i.lg);
        packet_len_q      <= 25'(mode_i.l_nom) + 25'(mode_i.post_len);
        refine_span_q     <= refine_span;
        refine_slack_q    <= refine_slack;
        sweep_magnitude_q <= sweep_magnitude;
        scale_high_q      <= spread + late_reach;
        scale_span_q      <= 25'(mode_i.l_nom) + 25'(spread) + 25'(late_reach);
        scale_both_q      <= (21'(spread) << 1) + 21'(late_reach) + 21'(early_reach);
      end
    end
  end

  // STAGE 2: PRODUCTS
  // With D = 2 R OSR, fc/fs = nco / 2^32 and B/fs = 1 / D. Both carrier bounds are
  // scaled by 200 D 2^32 so that they compare integers:
  // 0.99 fc - B/2 > 0 becomes 99 D nco > 50 2^32, and
  // 1.01 fc + B/2 < 0.45 fs becomes 101 D nco + 50 2^32 < 45 D 2^32.
  logic [WideWidth-1:0] carrier_scaled;
  logic [WideWidth-1:0] carrier_low_q;  // 99 D nco
  logic [WideWidth-1:0] carrier_high_q;  // 101 D nco
  logic [         15:0] carrier_limit_q;  // 45 D
  logic [         32:0] blocks_len_q;  // Nblk (N + Lg)
  logic [         31:0] packet_span_q;  // (L_nom + post_len) R
  logic [          9:0] decimation_total;
  logic [         50:0] span_need_q;  // (S + 8) (L_nom + E_hi)
  logic [         52:0] sweep_need_q;  // |sweep_delay| (E_hi + E_lo)
  logic [         31:0] slack_need_q;  // (2 taps + 32) L_nom
  logic                 window_wide_q;

  always_comb begin
    carrier_scaled   = WideWidth'(nco_ratio_q) << (32'(mode_i.osr_log2) + 1);
    decimation_total = 10'(mode_i.cic_ratio) << (32'(mode_i.osr_log2) + 1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q  <= 1'b0;
      ring_changed2_q <= 1'b0;
      carrier_low_q   <= '0;
      carrier_high_q  <= '0;
      carrier_limit_q <= '0;
      blocks_len_q    <= '0;
      packet_span_q   <= '0;
      span_need_q     <= '0;
      sweep_need_q    <= '0;
      slack_need_q    <= '0;
      window_wide_q   <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
      if (stage1_valid_q) begin
        ring_changed2_q <= ring_changed1_q;
        carrier_low_q   <= (carrier_scaled << 6) + (carrier_scaled << 5)
                         + (carrier_scaled << 1) + carrier_scaled;
        carrier_high_q  <= (carrier_scaled << 6) + (carrier_scaled << 5)
                         + (carrier_scaled << 2) + carrier_scaled;
        carrier_limit_q <= 16'(decimation_total) * 16'd45;
        blocks_len_q <= 33'(mode_i.nblk) * 33'(block_len_q);
        packet_span_q <= 32'(packet_len_q) * 32'(mode_i.cic_ratio);
        span_need_q <= 51'(refine_span_q) * 51'(scale_span_q);
        sweep_need_q <= 53'(sweep_magnitude_q) * 53'(scale_both_q);
        slack_need_q <= 32'(refine_slack_q) * 32'(mode_i.l_nom);
        window_wide_q <= (22'(scale_high_q) << 2) > 22'(mode_i.l_nom);
      end
    end
  end

  // STAGE 3: COMPARES
  rule_vec_t broken3;
  logic [39:0] data_end;
  logic [63:0] refine_need;  // ring frames held while the pass waits, times 256 L_nom
  logic [63:0] ring_room;  // ring frames, times 256 L_nom

  // The claim of one packet spans (S + 8) (1 + a) frames at the largest scale E_hi / L_nom,
  // the sweep correction at both ends of the scale range and the filter and burst slack. Both
  // sides are scaled by 256 L_nom, so the compare needs no division.
  always_comb begin
    data_end = 40'(mode_i.d0) + (40'(blocks_len_q) << mode_i.osr_log2);
    refine_need = ((64'(span_need_q) + 64'(slack_need_q)) << 8) + 64'(sweep_need_q);
    ring_room = 64'(mode_i.l_nom) << (32'(mode_i.ring_log2) + 8);

    broken3 = broken1_q;
    broken3[RuleCarrier] = (carrier_low_q <= CarrierHalf)
                         || (carrier_high_q + CarrierHalf >= (WideWidth'(carrier_limit_q) << 32));
    broken3[RulePacket] = (mode_i.nblk == '0)
                        || (data_end > 40'(mode_i.l_nom))
                        || (packet_span_q > PacketSpanLimit);
    // A refinement claim that does not fit the ring would stop the writer for good.
    broken3[RuleRefine] = broken1_q[RuleRefine]
                        || (mode_i.refine_enable
                            && (refine_need > ring_room));
    broken3[RuleWindow] = window_wide_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_valid_q  <= 1'b0;
      broken3_q       <= '0;
      ring_changed3_q <= 1'b0;
    end else begin
      stage3_valid_q <= stage2_valid_q;
      if (stage2_valid_q) begin
        broken3_q       <= broken3;
        ring_changed3_q <= ring_changed2_q;
      end
    end
  end

  // RESULT
  // Ring busy is sampled last so that it sees capture and claims at the decision.
  rule_vec_t broken;

  always_comb begin
    broken = broken3_q;
    broken[RuleRingBusy] = ring_changed3_q && ring_busy_i;

    rule_o = RuleNone;
    for (int rule = NumRules - 1; rule > 0; rule--) begin
      if (broken[rule]) begin
        rule_o = rule_e'(rule);
      end
    end
  end

  // Only a few fields of the active set are compared here.
  logic unused_fields;
  assign unused_fields = ^{mode_i, active_i};

  assign done_o = stage3_valid_q;
  assign busy_o = stage1_valid_q || stage2_valid_q || stage3_valid_q;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> !(stage1_valid_q || stage2_valid_q))
  else $error("COMMIT started while the checker was busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {stage1_valid_q, stage2_valid_q, stage3_valid_q}
  ))
  else $error("checker stages overlap");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !broken[RuleNone]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o && mode_i.refine_enable && rule_o == RuleNone
                   |-> 32'(mode_i.refine_win) <= Cfg.RefineWinMax)
  else $error("refinement window above its maximum accepted");

endmodule
