// Open packet records, their ring claims and the close that turns a packet into a job.
module eu_pkt_track
  import eu_pkg::*;
  import eu_job_seq_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault,
    parameter int unsigned FilterGuard = 4,  // frames kept beyond half the resampler taps
    localparam int unsigned NumSlots = 2  // one per detector packet slot
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  eu_mode_t                   mode_i,
    input  logic        [        63:0] cycle_i,
    input  eu_det_evt_t                det_evt_i,
    input  eu_health_t                 health_i,
    input  logic                       ring_drop_i,
    input  frame_idx_t                 ring_drop_index_i,
    input  logic                       ring_error_i,
    input  logic                       capture_resume_i,   // capture_off_i falls
    input  logic                       stop_i,             // capture skip or capture gap
    input  logic                       stop_skip_i,        // the stop is a CAPTURE_EN stop
    input  frame_idx_t                 stop_index_i,       // G of the stop
    input  logic                       protect_valid_i,
    input  frame_idx_t                 protect_ptr_i,
    output logic                       claim_added_o,
    output logic        [NumSlots-1:0] claim_valid_o,
    output frame_idx_t  [NumSlots-1:0] claim_start_o,
    output bank_use_t                  banks_o,
    output logic                       est_start_o,
    output time_t                      est_t_pre_o,
    output time_t                      est_t_post_o,
    output eu_mode_t                   est_mode_o,
    input  logic                       est_claimed_i,
    input  logic                       est_for_job_i,
    input  logic                       est_done_i,
    input  logic                       est_valid_i,
    input  logic        [        35:0] est_ratio_i,
    input  logic        [        35:0] est_rs_step_i,
    input  logic signed [        31:0] est_cd_step_in_i,
    input  logic signed [        31:0] est_cd_step_out_i,
    input  time_t                      est_t_pre_i,
    input  time_t                      est_t_post_i,
    input  logic        [        79:0] est_rs_start_i,
    input  frame_idx_t                 est_claim_end_i,
    input  frame_idx_t                 est_lead_start_i,
    output logic                       close_idle_o,
    output logic                       closing_o,
    output logic                       release_o,
    output logic                       rejected_o,
    input  logic                       queue_full_i,
    output logic                       push_o,
    output eu_job_t                    job_o,
    output logic                       span_low_o,
    output logic                       start_low_o
);

  localparam int unsigned BurstFrames = 8;
  // Frames from G on that can still hold samples from before a stop: the DDC filter history and,
  // after a capture gap, the clock-crossing FIFO.
  localparam int unsigned StopReach = 22;

  // OPEN PACKETS
  logic       [NumSlots-1:0]       slot_open;
  logic       [NumSlots-1:0]       slot_closing;
  logic       [NumSlots-1:0]       slot_timeout;
  logic       [NumSlots-1:0]       slot_gap;
  logic       [NumSlots-1:0]       slot_overrun;
  logic       [NumSlots-1:0]       slot_early_drop;  // a drop came before the claim was set
  frame_idx_t [NumSlots-1:0]       slot_early_last;  // newest frame of those drops
  logic       [NumSlots-1:0]       slot_claim_ready;
  ch_mask_t   [NumSlots-1:0]       slot_flagged;
  time_t      [NumSlots-1:0]       slot_t_pre;
  time_t      [NumSlots-1:0]       slot_t_post;
  logic       [NumSlots-1:0][63:0] slot_post_cycle;
  frame_idx_t [NumSlots-1:0]       slot_claim;
  frame_idx_t                      drop_last;  // last frame of the dropped burst
  eu_mode_t   [NumSlots-1:0]       slot_mode;
  logic       [NumSlots-1:0]       slot_life;  // a stop came while open or closing
  frame_idx_t [NumSlots-1:0]       slot_life_index;  // G of the first such stop
  logic       [NumSlots-1:0]       slot_prior;  // a stop came before the open
  frame_idx_t [NumSlots-1:0]       slot_prior_index;  // G of the latest such stop
  logic       [NumSlots-1:0]       slot_skip;  // open across a skip whose resume is to come

  logic                            slot_release;
  logic                            close_sel;
  logic                            evt_rejected;
  logic                            preamble_taken;

  assign evt_rejected   = det_evt_i.valid && det_evt_i.kind == DetPreamble
                          && (slot_open[det_evt_i.pkt] || slot_closing[det_evt_i.pkt])
                          && !(slot_release && close_sel == det_evt_i.pkt);
  assign preamble_taken = det_evt_i.valid && det_evt_i.kind == DetPreamble && !evt_rejected;

  // A dropped burst touches a claim that starts anywhere inside it.
  assign drop_last = {ring_drop_index_i[FrameIdxWidth-1:3], 3'd7};

  // CLAIM REACH
  // The scale is unknown while a packet is open, so its claim takes every term at the worst
  // scale that the postamble window can produce, which costs one division per packet. A slot
  // that closes first waits for its claim, and a slot released meanwhile drops the result.
  localparam int unsigned ScaleWidth = 19;  // E_hi and E_lo, samples
  localparam int unsigned LagWidth = 13;  // W_r plus the fine-timing lags
  localparam int unsigned SweepWidth = 32;
  localparam int unsigned ReachNumWidth = 52;
  localparam int unsigned ReachDenWidth = 32;
  // Legal modes keep the reach below 2^22 frames, and a larger one saturates.
  localparam int unsigned ReachWidth = 24;
  // Samples by which a postamble peak can lie beyond d + m on either side: after its crossing
  // by det_hold + 4 and a merged peak's 2, and one sample of fine timing at each end.
  localparam int unsigned LateReach = 8;
  localparam int unsigned EarlyReach = 4;
  localparam int unsigned SpreadWidth = 38;
  localparam logic [SpreadWidth-1:0] SpreadFactor = SpreadWidth'(10486);  // 0.01 in 2^-20

  typedef enum logic [2:0] {
    ReachIdle,
    ReachBounds,
    ReachProduct,
    ReachSum,
    ReachDivide,
    ReachBack,
    ReachWrite
  } reach_state_e;

  reach_state_e                             reach_state;
  logic         [             NumSlots-1:0] claim_pending;
  logic                                     reach_slot;
  logic                                     reach_cancel;
  logic                                     reach_round;
  logic                                     product_wait;
  logic         [           ScaleWidth-1:0] spread_q;  // d, half the window without its margin
  logic         [           ScaleWidth-1:0] hold_reach_q;  // m + det_hold + 8
  logic         [           ScaleWidth-1:0] early_reach_q;  // m + 4
  logic         [           ScaleWidth-1:0] scale_high_q;  // E_hi
  logic         [           ScaleWidth-1:0] scale_sweep_q;  // E_hi or E_lo by the sweep sign
  logic         [             LagWidth-1:0] lags_q;
  logic         [           SweepWidth-1:0] sweep_magnitude_q;
  logic                                     sweep_negative_q;
  logic         [        ReachDenWidth-1:0] reach_den_q;  // 256 L_nom
  logic         [        FrameIdxWidth-1:0] fixed_back_q;  // filter margin, half prototype and lags
  logic         [        ReachNumWidth-1:0] reach_num_q;
  logic         [        FrameIdxWidth-1:0] back_q;
  frame_idx_t                               claim_base_q;
  logic         [  LagWidth+ScaleWidth-1:0] lag_product;
  logic         [SweepWidth+ScaleWidth-1:0] sweep_product;
  logic                                     div_start;
  logic                                     claim_write;
  logic                                     div_busy;
  logic                                     div_done;
  logic         [           ReachWidth-1:0] div_quo;
  logic         [        ReachDenWidth-1:0] div_rem;
  logic                                     div_zero;
  logic                                     reach_sel;
  eu_mode_t                                 reach_mode;
  logic         [          SpreadWidth-1:0] spread_product;
  logic         [             LagWidth-1:0] window;
  logic         [          FrameIdxWidth:0] claim_difference;
  frame_idx_t                               clamped_base;

  assign reach_sel = !claim_pending[0];
  assign reach_mode = slot_mode[reach_sel];
  assign spread_product = SpreadWidth'(reach_mode.l_nom) * SpreadFactor;
  assign window = LagWidth'(refine_window(reach_mode, 12'(Cfg.RefineWinMax)));

  eu_umul #(
      .AWidth(LagWidth),
      .BWidth(ScaleWidth)
  ) u_lag_mul (
      .clk_i    (clk_i),
      .a_i      (lags_q),
      .b_i      (scale_high_q),
      .product_o(lag_product)
  );

  eu_umul #(
      .AWidth(SweepWidth),
      .BWidth(ScaleWidth)
  ) u_sweep_mul (
      .clk_i    (clk_i),
      .a_i      (sweep_magnitude_q),
      .b_i      (scale_sweep_q),
      .product_o(sweep_product)
  );

  eu_div #(
      .NumWidth(ReachNumWidth),
      .DenWidth(ReachDenWidth),
      .QuoWidth(ReachWidth)
  ) u_reach_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .num_i     (reach_num_q),
      .den_i     (reach_den_q),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .quo_o     (div_quo),
      .rem_o     (div_rem),
      .div_zero_o(div_zero)
  );

  assign claim_difference = {1'b0, slot_t_pre[reach_slot][TimeWidth-1:TimeFracWidth]}
                            - {1'b0, back_q};
  assign clamped_base = (protect_valid_i && claim_base_q < protect_ptr_i) ? protect_ptr_i
                                                                          : claim_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_state       <= ReachIdle;
      reach_slot        <= 1'b0;
      reach_cancel      <= 1'b0;
      reach_round       <= 1'b0;
      product_wait      <= 1'b0;
      spread_q          <= '0;
      hold_reach_q      <= '0;
      early_reach_q     <= '0;
      scale_high_q      <= '0;
      scale_sweep_q     <= '0;
      lags_q            <= '0;
      sweep_magnitude_q <= '0;
      sweep_negative_q  <= 1'b0;
      reach_den_q       <= '0;
      fixed_back_q      <= '0;
      reach_num_q       <= '0;
      back_q            <= '0;
      claim_base_q      <= '0;
      div_start         <= 1'b0;
    end else begin
      div_start <= 1'b0;
      if (slot_release && close_sel == reach_slot && reach_state != ReachIdle) begin
        reach_cancel <= 1'b1;
      end

      unique case (reach_state)
        ReachIdle: begin
          reach_cancel <= 1'b0;
          if (|claim_pending) begin
            reach_slot <= reach_sel;
            reach_round <= reach_mode.refine_enable;
            spread_q <= ScaleWidth'(spread_product >> 20) + 1'b1;
            hold_reach_q <= ScaleWidth'(reach_mode.post_margin) + ScaleWidth'(reach_mode.det_hold)
                            + ScaleWidth'(LateReach);
            early_reach_q <= ScaleWidth'(reach_mode.post_margin) + ScaleWidth'(EarlyReach);
            lags_q <= reach_mode.refine_enable ? window + LagWidth'(FineLags) : '0;
            sweep_magnitude_q <= reach_mode.sweep_delay[31] ? -reach_mode.sweep_delay
                                                            : reach_mode.sweep_delay;
            sweep_negative_q <= reach_mode.sweep_delay[31];
            reach_den_q <= {reach_mode.l_nom, 8'd0};
            fixed_back_q <= filter_margin(reach_mode, FilterGuard);
            if (reach_mode.refine_enable) begin
              fixed_back_q <= filter_margin(reach_mode, FilterGuard) +
                  ((FrameIdxWidth'(reach_mode.rs_taps) + 1'b1) >> 1) + FrameIdxWidth'(window) +
                  FrameIdxWidth'(FineLags);
            end
            reach_state <= ReachBounds;
          end
        end

        ReachBounds: begin
          scale_high_q  <= spread_q + hold_reach_q;
          scale_sweep_q <= sweep_negative_q ? spread_q + early_reach_q : spread_q + hold_reach_q;
          product_wait  <= 1'b0;
          reach_state   <= ReachProduct;
        end

        // Two cycles through the multipliers.
        ReachProduct: begin
          product_wait <= 1'b1;
          if (product_wait) begin
            reach_state <= ReachSum;
          end
        end

        // R = ceil((256 V E_hi + s E_s) / (256 L_nom))
        ReachSum: begin
          reach_num_q <= (ReachNumWidth'(lag_product) << 8) + ReachNumWidth'(sweep_product)
                         + ReachNumWidth'(reach_den_q) - 1'b1;
          div_start <= 1'b1;
          reach_state <= ReachDivide;
        end

        ReachDivide: begin
          if (div_done) begin
            back_q      <= fixed_back_q + FrameIdxWidth'(div_quo);
            reach_state <= ReachBack;
          end
        end

        ReachBack: begin
          if (claim_difference[FrameIdxWidth]) begin
            claim_base_q <= '0;
          end else if (reach_round) begin
            claim_base_q <= claim_difference[FrameIdxWidth-1:0] & ~FrameIdxWidth'(BurstFrames - 1);
          end else begin
            claim_base_q <= claim_difference[FrameIdxWidth-1:0];
          end
          reach_state <= ReachWrite;
        end

        ReachWrite: reach_state <= ReachIdle;

        default: reach_state <= ReachIdle;
      endcase
    end
  end

  assign claim_write = (reach_state == ReachWrite) && !reach_cancel
                       && !(slot_release && close_sel == reach_slot);

  // The remainder only rounds, and a zero divisor saturates like an overflow.
  logic unused_division;
  assign unused_division = ^{div_busy, div_rem, div_zero};

  // LATEST STOP
  // A packet that opens after a stop can still read below G or the frames just above it. A stop
  // in the cycle of the open counts as before it.
  logic       stop_seen;
  frame_idx_t latest_index;
  logic       skip_pending;  // the latest skip still waits for its resume
  logic       open_prior;
  frame_idx_t open_index;
  logic       open_skip;

  assign open_prior = stop_i || stop_seen;
  assign open_index = stop_i ? stop_index_i : latest_index;
  assign open_skip  = !capture_resume_i && ((stop_i && stop_skip_i) || skip_pending);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_seen    <= 1'b0;
      latest_index <= '0;
      skip_pending <= 1'b0;
    end else begin
      if (stop_i) begin
        stop_seen    <= 1'b1;
        latest_index <= stop_index_i;
      end
      if (capture_resume_i) begin
        skip_pending <= 1'b0;
      end else if (stop_i && stop_skip_i) begin
        skip_pending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_open        <= '0;
      slot_closing     <= '0;
      slot_timeout     <= '0;
      slot_gap         <= '0;
      slot_overrun     <= '0;
      slot_early_drop  <= '0;
      slot_early_last  <= '0;
      slot_claim_ready <= '0;
      slot_flagged     <= '0;
      slot_t_pre       <= '0;
      slot_t_post      <= '0;
      slot_post_cycle  <= '0;
      slot_claim       <= '0;
      slot_mode        <= '0;
      slot_life        <= '0;
      slot_life_index  <= '0;
      slot_prior       <= '0;
      slot_prior_index <= '0;
      slot_skip        <= '0;
      claim_pending    <= '0;
    end else begin
      // Health flags are gathered between preamble and postamble. A packet still open, and not
      // closing, when capture resumes after a skip has samples on both sides of the stop. Ring
      // losses count until the push, because the claim is held while the packet closes.
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_open[s] && !slot_closing[s]) begin
          slot_flagged[s] <= slot_flagged[s] | health_i.dead | health_i.clip;
          if (health_i.gap || (capture_resume_i && (slot_skip[s] || stop_skip_i))) begin
            slot_gap[s] <= 1'b1;
          end
        end
        if (slot_open[s] && stop_i && !slot_life[s]) begin
          slot_life[s]       <= 1'b1;
          slot_life_index[s] <= stop_index_i;
        end
        if (capture_resume_i) begin
          slot_skip[s] <= 1'b0;
        end else if (slot_open[s] && stop_i && stop_skip_i) begin
          slot_skip[s] <= 1'b1;
        end
        if (slot_open[s]) begin
          if (ring_error_i || (ring_drop_i && slot_claim_ready[s] && drop_last >= slot_claim[s]))
          begin
            slot_overrun[s] <= 1'b1;
          end
          if (ring_drop_i && !slot_claim_ready[s]) begin
            slot_early_drop[s] <= 1'b1;
            if (!slot_early_drop[s] || drop_last > slot_early_last[s]) begin
              slot_early_last[s] <= drop_last;
            end
          end
        end
      end

      // Drops before the claim count once it is known. A drop in the write cycle itself is
      // taken here, because the slot is not yet ready for the check above.
      if (claim_write) begin
        slot_claim[reach_slot]       <= clamped_base;
        slot_claim_ready[reach_slot] <= 1'b1;
        claim_pending[reach_slot]    <= 1'b0;
        if ((slot_early_drop[reach_slot] && slot_early_last[reach_slot] >= clamped_base)
            || (ring_drop_i && drop_last >= clamped_base)) begin
          slot_overrun[reach_slot] <= 1'b1;
        end
      end

      if (slot_release) begin
        slot_open[close_sel]        <= 1'b0;
        slot_closing[close_sel]     <= 1'b0;
        slot_timeout[close_sel]     <= 1'b0;
        slot_claim_ready[close_sel] <= 1'b0;
        claim_pending[close_sel]    <= 1'b0;
      end

      if (det_evt_i.valid) begin
        unique case (det_evt_i.kind)
          DetPreamble: begin
            if (preamble_taken) begin
              slot_open[det_evt_i.pkt]        <= 1'b1;
              slot_claim_ready[det_evt_i.pkt] <= 1'b0;
              claim_pending[det_evt_i.pkt]    <= 1'b1;
              slot_t_pre[det_evt_i.pkt]       <= det_evt_i.t;
              slot_mode[det_evt_i.pkt]        <= mode_i;
              slot_flagged[det_evt_i.pkt]     <= '0;
              slot_gap[det_evt_i.pkt]         <= 1'b0;
              slot_overrun[det_evt_i.pkt]     <= 1'b0;
              slot_early_drop[det_evt_i.pkt]  <= 1'b0;
              slot_life[det_evt_i.pkt]        <= 1'b0;
              slot_prior[det_evt_i.pkt]       <= open_prior;
              slot_prior_index[det_evt_i.pkt] <= open_index;
              slot_skip[det_evt_i.pkt]        <= open_skip;
            end
          end
          DetPostamble, DetTimeout: begin
            if (slot_open[det_evt_i.pkt] && !slot_closing[det_evt_i.pkt]) begin
              slot_closing[det_evt_i.pkt]    <= 1'b1;
              slot_timeout[det_evt_i.pkt]    <= (det_evt_i.kind == DetTimeout);
              slot_t_post[det_evt_i.pkt]     <= det_evt_i.t;
              slot_post_cycle[det_evt_i.pkt] <= cycle_i;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // SLOT CLAIMS AND BANKS
  always_comb begin
    banks_o = '0;
    for (int s = 0; s < NumSlots; s++) begin
      claim_valid_o[s] = (slot_open[s] || slot_closing[s]) && slot_claim_ready[s];
      claim_start_o[s] = slot_claim[s];
      if (slot_open[s] || slot_closing[s]) begin
        banks_o[TblPreamble][slot_mode[s].pre_bank]   = 1'b1;
        banks_o[TblPostamble][slot_mode[s].post_bank] = 1'b1;
        banks_o[TblMap][slot_mode[s].map_bank]        = 1'b1;
        banks_o[TblDdcFir][slot_mode[s].fir_bank]     = 1'b1;
        banks_o[TblRsProto][slot_mode[s].rs_bank]     = 1'b1;
      end
    end
  end

  assign claim_added_o = claim_write;

  // START OF CAPTURE
  // Both flags follow the estimator's outputs, which are final by its done, and the slot's
  // mode holds still while it closes, so they are settled by the push.
  logic       close_never_held;  // no block and no pass can run
  frame_idx_t close_back;

  assign close_never_held = start_low_o && (!slot_mode[close_sel].refine_enable || span_low_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_back  <= '0;
      span_low_o  <= 1'b0;
      start_low_o <= 1'b0;
    end else begin
      close_back  <= read_back(slot_mode[close_sel]);
      span_low_o  <= read_below_zero(est_lead_start_i, close_back);
      start_low_o <= read_below_zero(est_rs_start_i[79:32], close_back);
    end
  end

  // STOPS AT THE CLOSE
  // Every compare is registered on the estimator's outputs, which are final in its done cycle,
  // the cycle before the push. A stop in that cycle is taken into the compare directly, and a
  // stop in the push cycle reaches the queue entry in the next cycle. A packet that opened after
  // a stop reads across it if its first read lies below G + StopReach.
  logic       life_valid;
  frame_idx_t life_index;
  logic       life_hit_q;  // claim end above G of a stop while open
  logic       prior_reach_q;  // claim end above G of the stop before the open
  frame_idx_t prior_limit_q;  // G + StopReach + frames read below an output
  logic       start_near_q;  // first block read below the limit
  logic       lead_near_q;  // preamble span read below the limit
  logic       first_near;
  logic       close_crossing;  // the job reads below and from G of a stop

  assign life_valid = slot_life[close_sel] || stop_i;
  assign life_index = slot_life[close_sel] ? slot_life_index[close_sel] : stop_index_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      life_hit_q    <= 1'b0;
      prior_reach_q <= 1'b0;
      prior_limit_q <= '0;
      start_near_q  <= 1'b0;
      lead_near_q   <= 1'b0;
    end else begin
      life_hit_q    <= life_valid && est_claim_end_i > life_index;
      prior_reach_q <= est_claim_end_i > slot_prior_index[close_sel];
      prior_limit_q <= slot_prior_index[close_sel] + FrameIdxWidth'(StopReach) + close_back;
      start_near_q  <= est_rs_start_i[79:32] < prior_limit_q;
      lead_near_q   <= est_lead_start_i < prior_limit_q;
    end
  end

  // A skipped pass reads no span.
  assign first_near = start_near_q || start_low_o
                      || (slot_mode[close_sel].refine_enable && !span_low_o && lead_near_q);
  assign close_crossing = life_hit_q || (slot_prior[close_sel] && prior_reach_q && first_near);

  // A loss in the push cycle itself reaches neither the slot nor the queue entry.
  logic close_ring_hit;

  assign close_ring_hit = ring_error_i || (ring_drop_i && drop_last >= slot_claim[close_sel]);

  // CLOSING
  typedef enum logic [1:0] {
    CloseIdle,
    CloseEstimate,
    ClosePush
  } close_state_e;

  close_state_e                close_state;
  job_tag_t                    next_tag;
  logic                        estimate_used;
  logic         [NumSlots-1:0] close_ready;  // closing, with its claim set

  assign close_ready = slot_closing & ~claim_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_state <= CloseIdle;
      close_sel   <= 1'b0;
      est_start_o <= 1'b0;
    end else begin
      est_start_o <= 1'b0;
      unique case (close_state)
        CloseIdle: begin
          if (|close_ready && !est_claimed_i) begin
            close_sel   <= !close_ready[0];
            close_state <= CloseEstimate;
            est_start_o <= close_ready[0] ? !slot_timeout[0] : !slot_timeout[1];
          end
        end
        CloseEstimate: begin
          if (slot_timeout[close_sel] || (est_done_i && !est_for_job_i)) begin
            close_state <= ClosePush;
          end
        end
        ClosePush: close_state <= CloseIdle;
        default:   close_state <= CloseIdle;
      endcase
    end
  end

  assign slot_release  = (close_state == ClosePush);
  assign estimate_used = !slot_timeout[close_sel] && est_valid_i;

  assign close_idle_o  = (close_state == CloseIdle);
  assign closing_o     = |slot_closing;
  assign release_o     = slot_release;
  assign rejected_o    = evt_rejected;
  assign est_t_pre_o   = slot_t_pre[close_sel];
  assign est_t_post_o  = slot_t_post[close_sel];
  assign est_mode_o    = slot_mode[close_sel];

  logic [15:0] close_span;

  assign close_span = post_span(slot_mode[close_sel], 12'(Cfg.RefineWinMax));

  always_comb begin
    frame_idx_t post_frame;
    post_frame        = slot_t_post[close_sel][TimeWidth-1:TimeFracWidth];
    post_frame        = post_frame + FrameIdxWidth'(close_span);

    job_o             = '0;
    job_o.tag         = next_tag;
    job_o.t_pre       = slot_t_pre[close_sel];
    job_o.chan_mask   = slot_mode[close_sel].hydro_mask & ~slot_flagged[close_sel];
    job_o.claim_start = slot_claim[close_sel];
    job_o.claim_end   = post_frame + read_ahead(slot_mode[close_sel]) + 1'b1;
    job_o.post_cycle  = slot_post_cycle[close_sel];
    job_o.mode        = slot_mode[close_sel];

    // A job with no scale keeps the detector's preamble time, because the sweep correction
    // needs the scale, and reports no postamble time.
    job_o.t_post      = '0;

    // status in order of precedence
    if (!estimate_used) begin
      job_o.status = StatusNoPostamble;
    end else if (slot_overrun[close_sel] || close_ring_hit || close_never_held) begin
      job_o.status = StatusOverrun;
    end else if (slot_gap[close_sel] || close_crossing) begin
      job_o.status = StatusCaptureGap;
    end else begin
      job_o.status = StatusOk;
    end

    if (estimate_used) begin
      job_o.t_pre       = est_t_pre_i;
      job_o.t_post      = est_t_post_i;
      job_o.ratio       = est_ratio_i;
      job_o.rs_step     = est_rs_step_i;
      job_o.rs_start    = est_rs_start_i;
      job_o.cd_step_in  = est_cd_step_in_i;
      job_o.cd_step_out = est_cd_step_out_i;
      job_o.claim_end   = est_claim_end_i;
    end
  end

  assign push_o = slot_release && !queue_full_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_tag <= '0;
    end else if (push_o) begin
      next_tag <= next_tag + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  estimate_for_closing_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    est_start_o |-> slot_closing[close_sel] && !slot_timeout[close_sel]);
  claim_before_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_release |-> slot_claim_ready[close_sel] || reach_cancel);
  release_of_closing_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_release |-> slot_closing[close_sel]);
  push_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_release && !slot_timeout[close_sel] |-> $past(
      est_done_i && !est_for_job_i
  ));
  stop_index_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stop_i && stop_seen |-> stop_index_i >= latest_index);
  skip_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_pending |-> stop_seen);
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_checks
    slot_life_not_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_life[s] |-> stop_seen && slot_life_index[s] <= latest_index);
    slot_prior_not_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_prior[s] |-> stop_seen && slot_prior_index[s] <= latest_index);
    slot_skip_remembered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_skip[s] |-> (slot_life[s] || slot_prior[s]) && skip_pending);
  end
`endif

endmodule
