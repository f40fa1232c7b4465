// Packet tracking, Doppler estimate, job queue, ring claims and job control.
module eu_job_seq
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault,
    parameter int unsigned FilterGuard = 4  // frames kept beyond half the resampler taps
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  eu_mode_t              mode_i,
    input  logic           [63:0] cycle_i,
    input  eu_det_evt_t           det_evt_i,
    input  eu_health_t            health_i,
    input  logic                  ring_drop_i,
    input  frame_idx_t            ring_drop_index_i,
    input  logic                  ring_error_i,
    input  frame_idx_t            commit_ptr_i,
    output logic                  protect_valid_o,
    output frame_idx_t            protect_ptr_o,
    output logic                  claims_held_o,
    output bank_use_t             bank_use_o,
    input  logic                  desc_valid_i,
    input  eu_desc_t              desc_i,
    output logic                  desc_take_o,
    input  logic                  host_abort_i,
    output eu_job_t               job_o,
    output logic                  job_active_o,
    output logic                  job_abort_o,
    output logic                  rs_cmd_valid_o,
    input  logic                  rs_cmd_ready_i,
    output eu_blk_cmd_t           rs_cmd_o,
    input  logic                  rs_done_valid_i,
    input  eu_blk_done_t          rs_done_i,
    output logic                  cfo_cmd_valid_o,
    input  logic                  cfo_cmd_ready_i,
    output eu_blk_cmd_t           cfo_cmd_o,
    input  logic                  cfo_done_valid_i,
    input  eu_blk_done_t          cfo_done_i,
    output logic                  omp_cmd_valid_o,
    input  logic                  omp_cmd_ready_i,
    output eu_blk_cmd_t           omp_cmd_o,
    input  logic                  omp_done_valid_i,
    input  eu_blk_done_t          omp_done_i,
    output logic                  comb_cmd_valid_o,
    input  logic                  comb_cmd_ready_i,
    output eu_blk_cmd_t           comb_cmd_o,
    input  logic                  comb_done_valid_i,
    input  eu_blk_done_t          comb_done_i,
    output logic                  refine_req_valid_o,
    input  logic                  refine_req_ready_i,
    input  logic                  refine_rsp_valid_i,
    input  eu_refine_rsp_t        refine_rsp_i,
    input  logic                  refine_busy_i,
    output logic                  refine_no_peak_o,    // pass kept the coarse times
    output logic                  cpl_valid_o,
    input  logic                  cpl_ready_i,
    output eu_cpl_t               cpl_o,
    input  logic                  cpl_done_i,
    input  logic                  desc_error_i,
    output irq_vec_t              irq_events_o
);

  localparam int unsigned NumSlots = 2;  // one per detector packet slot
  localparam int unsigned Depth = Cfg.JobQueueDepth;
  localparam int unsigned NumClaims = NumSlots + Depth;
  localparam logic [35:0] RatioOne = 36'h1_0000_0000;
  localparam int unsigned BurstFrames = 8;

  // Frames read on either side of an output by the resampler filter.
  function automatic frame_idx_t filter_margin(input eu_mode_t mode);
    return ((FrameIdxWidth'(mode.rs_taps) + 1'b1) >> 1) + FrameIdxWidth'(FilterGuard);
  endfunction

  // Room for the sweep correction, which moves t_pre by up to 1% of sweep_delay.
  // The refinement pass also reads W_r outputs ahead of t_pre at step 1 + a, and
  // W_r/64 covers a coarse scale up to 1.5%.
  function automatic frame_idx_t open_margin(input eu_mode_t mode);
    logic [31:0] sweep_magnitude;
    logic [15:0] refine_extra;
    frame_idx_t margin;
    sweep_magnitude = mode.sweep_delay[31] ? -mode.sweep_delay : mode.sweep_delay;
    refine_extra = 16'(mode.refine_win) + 16'(mode.refine_win >> 6);
    refine_extra = refine_extra + ((16'(mode.rs_taps) + 16'd1) >> 1);
    margin = filter_margin(mode) + FrameIdxWidth'(sweep_magnitude >> 14);
    if (mode.refine_enable) begin
      margin = margin + FrameIdxWidth'(refine_extra);
    end
    return margin;
  endfunction

  // Outputs the postamble span reads from t_post on.
  function automatic logic [15:0] post_span(input eu_mode_t mode);
    return mode.refine_enable ? 16'(mode.post_len) + 16'(mode.refine_win) : '0;
  endfunction

  // Lowest t_pre frame whose preamble span reads no frame below 0. W_r + ceil(W_r/64) bounds
  // W_r (1 + a) for scales up to 1/64, and the last frame covers the rounding of the span start.
  function automatic logic [15:0] span_floor(input eu_mode_t mode);
    logic [15:0] window;
    window = 16'(mode.refine_win) + ((16'(mode.refine_win) + 16'd63) >> 6);
    return window + 16'(mode.rs_taps >> 1) + 16'd1;
  endfunction

  irq_vec_t                        irq_next;

  // OPEN PACKETS
  logic       [NumSlots-1:0]       slot_open;
  logic       [NumSlots-1:0]       slot_closing;
  logic       [NumSlots-1:0]       slot_timeout;
  logic       [NumSlots-1:0]       slot_gap;
  logic       [NumSlots-1:0]       slot_overrun;
  logic       [NumSlots-1:0]       slot_claim_ready;
  ch_mask_t   [NumSlots-1:0]       slot_flagged;
  time_t      [NumSlots-1:0]       slot_t_pre;
  time_t      [NumSlots-1:0]       slot_t_post;
  logic       [NumSlots-1:0][63:0] slot_post_cycle;
  frame_idx_t [NumSlots-1:0]       slot_claim;
  frame_idx_t                      drop_last;  // last frame of the dropped burst
  eu_mode_t   [NumSlots-1:0]       slot_mode;

  logic                            slot_release;
  logic                            close_sel;
  logic                            evt_rejected;
  logic                            preamble_taken;

  assign evt_rejected   = det_evt_i.valid && det_evt_i.kind == DetPreamble
                          && (slot_open[det_evt_i.pkt] || slot_closing[det_evt_i.pkt])
                          && !(slot_release && close_sel == det_evt_i.pkt);
  assign preamble_taken = det_evt_i.valid && det_evt_i.kind == DetPreamble && !evt_rejected;

  // The claim of a new packet is set three cycles after its preamble: margin
  // from the snapshot, saturating subtract, then the clamp to the pointer.
  logic       [            2:0] open_stage;
  logic                         open_pkt;
  logic                         open_round;
  frame_idx_t                   open_margin_q;
  frame_idx_t                   open_base;
  frame_idx_t                   clamped_base;
  logic       [FrameIdxWidth:0] open_difference;

  assign open_difference = {1'b0, slot_t_pre[open_pkt][TimeWidth-1:TimeFracWidth]}
                           - {1'b0, open_margin_q};
  assign clamped_base = (protect_valid_o && open_base < protect_ptr_o) ? protect_ptr_o : open_base;

  // A dropped burst touches a claim that starts anywhere inside it.
  assign drop_last = {ring_drop_index_i[FrameIdxWidth-1:3], 3'd7};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_stage    <= '0;
      open_pkt      <= 1'b0;
      open_margin_q <= '0;
      open_round    <= 1'b0;
      open_base     <= '0;
    end else begin
      open_stage <= {open_stage[1:0], preamble_taken};
      if (preamble_taken) begin
        open_pkt <= det_evt_i.pkt;
      end
      open_margin_q <= open_margin(slot_mode[open_pkt]);
      open_round    <= slot_mode[open_pkt].refine_enable;
      if (open_difference[FrameIdxWidth]) begin
        open_base <= '0;
      end else if (open_round) begin
        open_base <= open_difference[FrameIdxWidth-1:0] & ~FrameIdxWidth'(BurstFrames - 1);
      end else begin
        open_base <= open_difference[FrameIdxWidth-1:0];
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
      slot_claim_ready <= '0;
      slot_flagged     <= '0;
      slot_t_pre       <= '0;
      slot_t_post      <= '0;
      slot_post_cycle  <= '0;
      slot_claim       <= '0;
      slot_mode        <= '0;
    end else begin
      // flags gathered between preamble and postamble
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_open[s] && !slot_closing[s]) begin
          slot_flagged[s] <= slot_flagged[s] | health_i.dead | health_i.clip;
          if (health_i.gap) begin
            slot_gap[s] <= 1'b1;
          end
          if (ring_error_i
              || (ring_drop_i
                  && (!slot_claim_ready[s] || drop_last >= slot_claim[s]))) begin
            slot_overrun[s] <= 1'b1;
          end
        end
      end

      if (open_stage[2]) begin
        slot_claim[open_pkt]       <= clamped_base;
        slot_claim_ready[open_pkt] <= 1'b1;
      end

      if (slot_release) begin
        slot_open[close_sel]        <= 1'b0;
        slot_closing[close_sel]     <= 1'b0;
        slot_timeout[close_sel]     <= 1'b0;
        slot_claim_ready[close_sel] <= 1'b0;
      end

      if (det_evt_i.valid) begin
        unique case (det_evt_i.kind)
          DetPreamble: begin
            if (preamble_taken) begin
              slot_open[det_evt_i.pkt]        <= 1'b1;
              slot_claim_ready[det_evt_i.pkt] <= 1'b0;
              slot_t_pre[det_evt_i.pkt]       <= det_evt_i.t;
              slot_mode[det_evt_i.pkt]        <= mode_i;
              slot_flagged[det_evt_i.pkt]     <= '0;
              slot_gap[det_evt_i.pkt]         <= 1'b0;
              slot_overrun[det_evt_i.pkt]     <= 1'b0;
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

  // DOPPLER ESTIMATE
  typedef enum logic [1:0] {
    CloseIdle,
    CloseEstimate,
    ClosePush
  } close_state_e;

  close_state_e        close_state;

  // The closing packet and the running job's refinement share the estimator. A
  // closing packet goes first, and the recomputation starts only when no slot is
  // closing.
  logic                close_est_start;
  logic                rescale_est_start;
  logic                est_claimed;
  logic                est_for_job;  // the running job's recomputation owns the result
  time_t               est_t_pre_in;
  time_t               est_t_post_in;
  eu_mode_t            est_mode_in;
  logic         [35:0] est_ratio_base;
  logic         [15:0] est_span;

  logic                est_start;
  logic                est_busy;
  logic                est_done;
  logic                est_valid;
  logic         [35:0] est_ratio;
  logic         [35:0] est_rs_step;
  logic signed  [31:0] est_cd_step_in;
  logic signed  [31:0] est_cd_step_out;
  time_t               est_t_pre;
  time_t               est_t_post;
  logic         [79:0] est_rs_start;
  logic         [63:0] est_blk_step;
  frame_idx_t          est_claim_end;

  assign est_start   = close_est_start || rescale_est_start;
  assign est_claimed = est_busy || est_start;

  eu_doppler_est #(
      .Cfg(Cfg)
  ) u_doppler_est (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (est_start),
      .t_pre_i      (est_t_pre_in),
      .t_post_i     (est_t_post_in),
      .mode_i       (est_mode_in),
      .margin_i     (8'(filter_margin(est_mode_in))),
      .ratio_base_i (est_ratio_base),
      .span_i       (est_span),
      .busy_o       (est_busy),
      .done_o       (est_done),
      .valid_o      (est_valid),
      .ratio_o      (est_ratio),
      .rs_step_o    (est_rs_step),
      .cd_step_in_o (est_cd_step_in),
      .cd_step_out_o(est_cd_step_out),
      .t_pre_o      (est_t_pre),
      .t_post_o     (est_t_post),
      .rs_start_o   (est_rs_start),
      .blk_step_o   (est_blk_step),
      .claim_end_o  (est_claim_end)
  );

  // CLOSING
  logic     queue_full;
  logic     push;
  job_tag_t next_tag;
  eu_job_t  new_job;
  logic     estimate_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_state     <= CloseIdle;
      close_sel       <= 1'b0;
      close_est_start <= 1'b0;
    end else begin
      close_est_start <= 1'b0;
      unique case (close_state)
        CloseIdle: begin
          if (|slot_closing && !est_claimed) begin
            close_sel       <= !slot_closing[0];
            close_state     <= CloseEstimate;
            close_est_start <= slot_closing[0] ? !slot_timeout[0] : !slot_timeout[1];
          end
        end
        CloseEstimate: begin
          if (slot_timeout[close_sel] || (est_done && !est_for_job)) begin
            close_state <= ClosePush;
          end
        end
        ClosePush: close_state <= CloseIdle;
        default:   close_state <= CloseIdle;
      endcase
    end
  end

  assign slot_release  = (close_state == ClosePush);
  assign estimate_used = !slot_timeout[close_sel] && est_valid;

  always_comb begin
    frame_idx_t post_frame;
    post_frame          = slot_t_post[close_sel][TimeWidth-1:TimeFracWidth];
    post_frame          = post_frame + FrameIdxWidth'(post_span(slot_mode[close_sel]));

    new_job             = '0;
    new_job.tag         = next_tag;
    new_job.t_pre       = slot_t_pre[close_sel];
    new_job.t_post      = slot_t_post[close_sel];
    new_job.chan_mask   = slot_mode[close_sel].hydro_mask & ~slot_flagged[close_sel];
    new_job.claim_start = slot_claim[close_sel];
    new_job.claim_end   = post_frame + filter_margin(slot_mode[close_sel]) + 1'b1;
    new_job.post_cycle  = slot_post_cycle[close_sel];
    new_job.mode        = slot_mode[close_sel];

    // status in order of precedence
    if (!estimate_used) begin
      new_job.status = StatusNoPostamble;
    end else if (slot_overrun[close_sel]) begin
      new_job.status = StatusOverrun;
    end else if (slot_gap[close_sel]) begin
      new_job.status = StatusCaptureGap;
    end else begin
      new_job.status = StatusOk;
    end

    if (estimate_used) begin
      new_job.t_pre       = est_t_pre;
      new_job.t_post      = est_t_post;
      new_job.ratio       = est_ratio;
      new_job.rs_step     = est_rs_step;
      new_job.rs_start    = est_rs_start;
      new_job.cd_step_in  = est_cd_step_in;
      new_job.cd_step_out = est_cd_step_out;
      new_job.claim_end   = est_claim_end;
    end
  end

  assign push = slot_release && !queue_full;

  // PREAMBLE SPAN LIMIT
  // The corrected t_pre is final several cycles before the estimator's done, and the slot's
  // mode holds still while it closes, so both registers are settled by the push. A t_pre
  // frame with the top bit set is a sweep correction that went below frame 0.
  logic       [15:0] close_span_floor;
  logic              close_span_low;  // the preamble span would start below frame 0
  frame_idx_t        close_pre_frame;

  assign close_pre_frame = est_t_pre[TimeWidth-1:TimeFracWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_span_floor <= '0;
      close_span_low   <= 1'b0;
    end else begin
      close_span_floor <= span_floor(slot_mode[close_sel]);
      close_span_low   <= close_pre_frame[FrameIdxWidth-1]
                          || (close_pre_frame < FrameIdxWidth'(close_span_floor));
    end
  end

  // JOB QUEUE
  typedef enum logic [2:0] {
    JobIdle,
    JobRefine,
    JobRescale,
    JobRun,
    JobDrain,
    JobCpl,
    JobWait
  } job_state_e;

  job_state_e             job_state;

  logic                   pop;
  logic                   job_start;
  logic                   refine_update;
  eu_job_t                refined_job;
  logic                   advance_apply;
  frame_idx_t             advance_claim;
  logic                   head_ready;
  logic                   head_valid;
  eu_job_t                head_job;
  status_e                head_status;
  logic                   head_claim_valid;
  frame_idx_t             head_claim;
  logic       [     63:0] head_step;
  logic                   head_span_low;
  bank_use_t              queue_banks;
  logic       [Depth-1:0] queue_claim_valid;
  frame_idx_t [Depth-1:0] queue_claim_start;

  eu_job_queue #(
      .Cfg(Cfg)
  ) u_job_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_i            (push),
      .job_i             (new_job),
      .blk_step_i        (est_blk_step),
      .span_low_i        (close_span_low),
      .pop_i             (pop),
      .running_i         (job_state != JobIdle),
      .ring_drop_i       (ring_drop_i),
      .ring_drop_index_i (ring_drop_index_i),
      .ring_error_i      (ring_error_i),
      .commit_ptr_i      (commit_ptr_i),
      .advance_i         (advance_apply),
      .advance_claim_i   (advance_claim),
      .update_i          (refine_update),
      .update_job_i      (refined_job),
      .update_blk_step_i (est_blk_step),
      .full_o            (queue_full),
      .head_valid_o      (head_valid),
      .head_o            (head_job),
      .head_status_o     (head_status),
      .head_claim_valid_o(head_claim_valid),
      .head_claim_o      (head_claim),
      .head_blk_step_o   (head_step),
      .head_span_low_o   (head_span_low),
      .claim_valid_o     (queue_claim_valid),
      .claim_start_o     (queue_claim_start),
      .bank_use_o        (queue_banks)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_tag <= '0;
    end else if (push) begin
      next_tag <= next_tag + 1'b1;
    end
  end

  // JOB CONTROL
  status_e        run_status;
  addr_t          run_scratch_base;
  logic    [31:0] run_scratch_size;
  logic           no_desc_raised;
  logic    [31:0] watchdog_count;
  logic           watchdog_expired;
  logic           cpl_sent;

  logic           sched_clear;
  logic           sched_enable;
  logic           stop_request;
  logic    [15:0] sched_blocks_done;
  logic           sched_finished;
  logic           sched_drained;
  logic           sched_axi_error;
  logic           sched_rs_advance;

  logic           refine_taken;  // request accepted, response still due
  logic           rescale_started;
  time_t          refined_t_pre;
  time_t          refined_t_post;
  logic           rescale_done;
  logic           rescale_start_low;  // recomputed start below half the prototype

  always_comb begin
    job_o              = head_job;
    job_o.status       = run_status;
    job_o.scratch_base = run_scratch_base;
    job_o.scratch_size = run_scratch_size;
  end

  // The committed pointer only grows, so its registered copy can start a job a cycle late
  // but never early. It keeps the port off the compare that drives desc_take_o.
  frame_idx_t commit_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ptr_q <= '0;
    end else begin
      commit_ptr_q <= commit_ptr_i;
    end
  end

  assign head_ready = head_valid && (head_status != StatusOk || commit_ptr_q > head_job.claim_end);
  assign job_start = (job_state == JobIdle) && head_ready && desc_valid_i && !desc_error_i;
  assign pop = (job_state == JobWait) && cpl_done_i;

  // The descriptor is taken in the cycle its fields are copied.
  assign desc_take_o = job_start;

  assign watchdog_expired = (head_job.mode.job_watchdog != '0)
                            && (watchdog_count >= head_job.mode.job_watchdog);

  // REFINEMENT PASS
  assign refine_req_valid_o = (job_state == JobRefine) && !refine_taken && !stop_request;
  assign rescale_done = (job_state == JobRescale) && rescale_started && est_done && est_for_job;
  assign refine_update = rescale_done && est_valid && !rescale_start_low && !stop_request;

  // A recomputed rs_start below half the prototype would start the first block read below
  // frame 0, so the job keeps its coarse values instead. rs_start is final several cycles
  // before the estimator's done.
  frame_idx_t rescale_start_frame;

  assign rescale_start_frame = est_rs_start[79:32];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescale_start_low <= 1'b0;
    end else begin
      rescale_start_low <= rescale_start_frame[FrameIdxWidth-1]
                           || (rescale_start_frame < FrameIdxWidth'(head_job.mode.rs_taps >> 1));
    end
  end

  always_comb begin
    est_t_pre_in   = slot_t_pre[close_sel];
    est_t_post_in  = slot_t_post[close_sel];
    est_mode_in    = slot_mode[close_sel];
    est_ratio_base = RatioOne;
    est_span       = post_span(slot_mode[close_sel]);
    if (rescale_est_start) begin
      est_t_pre_in   = refined_t_pre;
      est_t_post_in  = refined_t_post;
      est_mode_in    = head_job.mode;
      est_ratio_base = head_job.ratio;
      est_span       = '0;
    end
  end

  // Refined times replace the coarse ones. They still carry the sweep bias of the
  // scale left over after the coarse pass, which the estimator removes.
  always_comb begin
    refined_job             = head_job;
    refined_job.t_pre       = est_t_pre;
    refined_job.t_post      = est_t_post;
    refined_job.ratio       = est_ratio;
    refined_job.rs_step     = est_rs_step;
    refined_job.rs_start    = est_rs_start;
    refined_job.cd_step_in  = est_cd_step_in;
    refined_job.cd_step_out = est_cd_step_out;
    refined_job.claim_end   = est_claim_end;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state         <= JobIdle;
      run_status        <= StatusOk;
      run_scratch_base  <= '0;
      run_scratch_size  <= '0;
      no_desc_raised    <= 1'b0;
      watchdog_count    <= '0;
      cpl_sent          <= 1'b0;
      refine_taken      <= 1'b0;
      rescale_started   <= 1'b0;
      rescale_est_start <= 1'b0;
      est_for_job       <= 1'b0;
      refined_t_pre     <= '0;
      refined_t_post    <= '0;
      refine_no_peak_o  <= 1'b0;
    end else begin
      rescale_est_start <= 1'b0;
      refine_no_peak_o  <= 1'b0;
      if (close_est_start) begin
        est_for_job <= 1'b0;
      end else if (rescale_est_start) begin
        est_for_job <= 1'b1;
      end

      unique case (job_state)
        JobIdle: begin
          if (job_start) begin
            run_status       <= head_status;
            run_scratch_base <= desc_i.scratch_addr;
            run_scratch_size <= desc_i.scratch_size;
            no_desc_raised   <= 1'b0;
            watchdog_count   <= '0;
            cpl_sent         <= 1'b0;
            refine_taken     <= 1'b0;
            rescale_started  <= 1'b0;
            if (head_status != StatusOk) begin
              job_state <= JobCpl;
            end else if (head_job.mode.refine_enable && head_span_low) begin
              // A span read below frame 0 wraps to a frame near 2^48 and waits on the committed
              // pointer for ever, so the job skips the pass and keeps its coarse values.
              refine_no_peak_o <= 1'b1;
              job_state        <= JobRun;
            end else if (head_job.mode.refine_enable) begin
              job_state <= JobRefine;
            end else begin
              job_state <= JobRun;
            end
          end else if (head_ready && !desc_valid_i && !desc_error_i) begin
            no_desc_raised <= 1'b1;
          end
        end

        // A stop before the request is taken withdraws it. Once taken, the pass
        // answers exactly once, and the drain waits for that answer.
        JobRefine: begin
          watchdog_count <= watchdog_count + 1'b1;
          if (refine_req_valid_o && refine_req_ready_i) begin
            refine_taken <= 1'b1;
          end
          if (refine_rsp_valid_i) begin
            refine_taken   <= 1'b0;
            refined_t_pre  <= refine_rsp_i.t_pre;
            refined_t_post <= refine_rsp_i.t_post;
            if (refine_rsp_i.status == RefineAxiError) begin
              run_status <= StatusAxiError;
              job_state  <= JobCpl;
            end else if (refine_rsp_i.status == RefineAborted || host_abort_i) begin
              run_status <= StatusAborted;
              job_state  <= JobCpl;
            end else if (watchdog_expired) begin
              run_status <= StatusTimeout;
              job_state  <= JobCpl;
            end else if (refine_rsp_i.status == RefineOk) begin
              job_state <= JobRescale;
            end else begin
              refine_no_peak_o <= 1'b1;
              job_state        <= JobRun;
            end
          end else if (host_abort_i) begin
            run_status <= StatusAborted;
            job_state  <= JobDrain;
          end else if (watchdog_expired) begin
            run_status <= StatusTimeout;
            job_state  <= JobDrain;
          end
        end

        // M, the scale, the start and the carrier steps again from the refined times
        JobRescale: begin
          watchdog_count <= watchdog_count + 1'b1;
          if (host_abort_i) begin
            run_status <= StatusAborted;
            job_state  <= JobCpl;
          end else if (watchdog_expired) begin
            run_status <= StatusTimeout;
            job_state  <= JobCpl;
          end else if (rescale_done) begin
            refine_no_peak_o <= !est_valid || rescale_start_low;
            job_state        <= JobRun;
          end else if (!rescale_started && (close_state == CloseIdle) && !(|slot_closing)
                       && !est_claimed) begin
            rescale_est_start <= 1'b1;
            rescale_started   <= 1'b1;
          end
        end

        JobRun: begin
          watchdog_count <= watchdog_count + 1'b1;
          if (sched_finished && sched_drained) begin
            job_state <= JobCpl;
          end else if (host_abort_i) begin
            run_status <= StatusAborted;
            job_state  <= JobDrain;
          end else if (sched_axi_error) begin
            run_status <= StatusAxiError;
            job_state  <= JobDrain;
          end else if (watchdog_expired) begin
            run_status <= StatusTimeout;
            job_state  <= JobDrain;
          end
        end

        // Units see job_abort_o until every command they took has its done.
        JobDrain: begin
          if (refine_rsp_valid_i) begin
            refine_taken <= 1'b0;
          end
          if (sched_drained && !refine_taken && !refine_busy_i) begin
            job_state <= JobCpl;
          end
        end

        JobCpl: begin
          if (cpl_ready_i) begin
            cpl_sent  <= 1'b1;
            job_state <= JobWait;
          end
        end

        JobWait: begin
          if (cpl_done_i) begin
            job_state <= JobIdle;
          end
        end

        default: job_state <= JobIdle;
      endcase
    end
  end

  // COMPLETION RECORD
  always_comb begin
    cpl_o            = '0;
    cpl_o.tag        = job_o.tag;
    cpl_o.status     = run_status;
    cpl_o.ratio      = job_o.ratio;
    cpl_o.t_pre      = job_o.t_pre;
    cpl_o.t_post     = job_o.t_post;
    cpl_o.blocks     = sched_blocks_done;
    cpl_o.post_cycle = job_o.post_cycle;
    cpl_o.chan_mask  = job_o.chan_mask;
  end

  // Issue nothing in the cycle that a stop is seen.
  assign stop_request = host_abort_i || sched_axi_error || watchdog_expired;
  assign sched_enable = (job_state == JobRun) && !stop_request;

  // The scheduler is cleared as a job leaves, so the completion of a job
  // that never ran reports no blocks.
  assign sched_clear  = pop;

  assign job_active_o = (job_state != JobIdle);
  assign job_abort_o  = (job_state == JobDrain);
  assign cpl_valid_o  = (job_state == JobCpl);

  // BLOCK SCHEDULER
  eu_blk_sched #(
      .Cfg(Cfg)
  ) u_blk_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (sched_clear),
      .enable_i         (sched_enable),
      .tag_i            (job_o.tag),
      .nblk_i           (job_o.mode.nblk),
      .chan_mask_i      (job_o.chan_mask),
      .rs_cmd_valid_o   (rs_cmd_valid_o),
      .rs_cmd_ready_i   (rs_cmd_ready_i),
      .rs_cmd_o         (rs_cmd_o),
      .rs_done_valid_i  (rs_done_valid_i),
      .rs_done_i        (rs_done_i),
      .cfo_cmd_valid_o  (cfo_cmd_valid_o),
      .cfo_cmd_ready_i  (cfo_cmd_ready_i),
      .cfo_cmd_o        (cfo_cmd_o),
      .cfo_done_valid_i (cfo_done_valid_i),
      .cfo_done_i       (cfo_done_i),
      .omp_cmd_valid_o  (omp_cmd_valid_o),
      .omp_cmd_ready_i  (omp_cmd_ready_i),
      .omp_cmd_o        (omp_cmd_o),
      .omp_done_valid_i (omp_done_valid_i),
      .omp_done_i       (omp_done_i),
      .comb_cmd_valid_o (comb_cmd_valid_o),
      .comb_cmd_ready_i (comb_cmd_ready_i),
      .comb_cmd_o       (comb_cmd_o),
      .comb_done_valid_i(comb_done_valid_i),
      .comb_done_i      (comb_done_i),
      .blocks_done_o    (sched_blocks_done),
      .finished_o       (sched_finished),
      .drained_o        (sched_drained),
      .axi_error_o      (sched_axi_error),
      .rs_advance_o     (sched_rs_advance)
  );

  // CLAIM ADVANCE
  // The running claim follows the start of the next block's input window,
  // less the filter margin. The 80-bit position is summed in two halves.
  typedef enum logic [1:0] {
    AdvanceIdle,
    AdvanceLow,
    AdvanceHigh,
    AdvanceApply
  } advance_state_e;

  advance_state_e                   advance_state;
  logic           [           79:0] window_pos;  // input position of the next block, 48.32
  logic           [           39:0] window_low;
  logic                             window_carry;
  logic           [            7:0] advance_pending;  // resampler dones not applied yet
  frame_idx_t                       run_margin;
  logic           [           79:0] head_blk_step;
  logic                             advance_take;
  logic           [FrameIdxWidth:0] window_difference;

  assign head_blk_step = 80'(head_step);
  assign advance_take = (advance_state == AdvanceIdle) && (advance_pending != '0);
  assign window_difference = {1'b0, window_pos[79:32]} - {1'b0, run_margin};
  assign advance_apply     = (advance_state == AdvanceApply) && head_claim_valid
                             && (advance_claim > head_claim);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_state   <= AdvanceIdle;
      window_pos      <= '0;
      window_low      <= '0;
      window_carry    <= 1'b0;
      advance_pending <= '0;
      advance_claim   <= '0;
      run_margin      <= '0;
    end else if (job_start) begin
      advance_state   <= AdvanceIdle;
      window_pos      <= head_job.rs_start;
      advance_pending <= '0;
      run_margin      <= filter_margin(head_job.mode);
    end else if (refine_update) begin
      advance_state   <= AdvanceIdle;
      window_pos      <= est_rs_start;
      advance_pending <= '0;
    end else begin
      advance_pending <= advance_pending + 8'(sched_rs_advance) - 8'(advance_take);
      unique case (advance_state)
        AdvanceIdle: begin
          if (advance_take) begin
            {window_carry, window_low} <= {1'b0, window_pos[39:0]} + {1'b0, head_blk_step[39:0]};
            advance_state <= AdvanceLow;
          end
        end
        AdvanceLow: begin
          window_pos <= {window_pos[79:40] + head_blk_step[79:40] + 40'(window_carry), window_low};
          advance_state <= AdvanceHigh;
        end
        AdvanceHigh: begin
          advance_claim <= window_difference[FrameIdxWidth] ? '0
                           : window_difference[FrameIdxWidth-1:0];
          advance_state <= AdvanceApply;
        end
        AdvanceApply: advance_state <= AdvanceIdle;
        default:      advance_state <= AdvanceIdle;
      endcase
    end
  end

  // PROTECTION POINTER
  logic       [NumClaims-1:0] claim_valid;
  frame_idx_t [NumClaims-1:0] claim_start;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      claim_valid[s] = (slot_open[s] || slot_closing[s]) && slot_claim_ready[s];
      claim_start[s] = slot_claim[s];
    end
    for (int q = 0; q < Depth; q++) begin
      claim_valid[NumSlots+q] = queue_claim_valid[q];
      claim_start[NumSlots+q] = queue_claim_start[q];
    end
  end

  eu_claims #(
      .NumClaims(NumClaims)
  ) u_claims (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .added_i        (open_stage[2]),
      .valid_i        (claim_valid),
      .start_i        (claim_start),
      .protect_valid_o(protect_valid_o),
      .protect_ptr_o  (protect_ptr_o)
  );

  assign claims_held_o = protect_valid_o;

  // TABLE BANKS IN USE
  bank_use_t banks_now;

  always_comb begin
    banks_now = queue_banks;
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_open[s] || slot_closing[s]) begin
        banks_now[TblPreamble][slot_mode[s].pre_bank]   = 1'b1;
        banks_now[TblPostamble][slot_mode[s].post_bank] = 1'b1;
        banks_now[TblMap][slot_mode[s].map_bank]        = 1'b1;
        banks_now[TblDdcFir][slot_mode[s].fir_bank]     = 1'b1;
        banks_now[TblRsProto][slot_mode[s].rs_bank]     = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_use_o <= '0;
    end else begin
      bank_use_o <= banks_now;
    end
  end

  // INTERRUPT CAUSES
  ch_mask_t health_flags_seen;
  logic     gap_seen;

  always_comb begin
    irq_next = '0;
    irq_next[IrqJobDone] = pop;
    irq_next[IrqJobError] = pop && run_status != StatusOk;
    irq_next[IrqNoPost] = pop && run_status == StatusNoPostamble;
    irq_next[IrqNoDesc]     = (job_state == JobIdle) && head_ready && !desc_valid_i
                              && !desc_error_i && !no_desc_raised;
    irq_next[IrqOverrun] = ring_drop_i;
    irq_next[IrqCaptureGap] = health_i.gap && !gap_seen;
    irq_next[IrqHealth] = |((health_i.dead | health_i.clip) & ~health_flags_seen);
    irq_next[IrqQueueFull]  = (slot_release && queue_full) || evt_rejected
                              || (det_evt_i.valid && det_evt_i.kind == DetDrop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_events_o      <= '0;
      health_flags_seen <= '0;
      gap_seen          <= 1'b0;
    end else begin
      irq_events_o      <= irq_next;
      health_flags_seen <= health_i.dead | health_i.clip;
      gap_seen          <= health_i.gap;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  cpl_after_last_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid_o && run_status == StatusOk |-> sched_finished && sched_drained);
  cpl_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> sched_drained);
  cpl_once_per_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> !cpl_sent);
  cpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ));
  no_commands_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_state == JobIdle |-> !(rs_cmd_valid_o || cfo_cmd_valid_o || omp_cmd_valid_o
                               || comb_cmd_valid_o));
  start_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start && head_status == StatusOk |-> commit_ptr_i > head_job.claim_end);
  estimator_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) est_start |-> !est_busy);
  one_estimator_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(close_est_start && rescale_est_start));
  no_commands_during_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_state inside {JobRefine, JobRescale} |-> !(rs_cmd_valid_o || cfo_cmd_valid_o
                                                  || omp_cmd_valid_o || comb_cmd_valid_o));
  pass_only_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refine_req_valid_o |-> head_job.mode.refine_enable && run_status == StatusOk);
  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refine_req_valid_o && !refine_req_ready_i |=> refine_req_valid_o || stop_request);
  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refine_rsp_valid_i |-> refine_taken && job_state inside {JobRefine, JobDrain});
  no_completion_before_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> !refine_taken);
  no_pass_below_frame_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refine_req_valid_o |-> !head_span_low);
  low_span_skipped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start && head_status == StatusOk && head_job.mode.refine_enable && head_span_low
    |=> job_state == JobRun && refine_no_peak_o);
  no_update_below_prototype :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refine_update |-> !rescale_start_frame[FrameIdxWidth-1]
                      && rescale_start_frame >= FrameIdxWidth'(head_job.mode.rs_taps >> 1));
`endif

endmodule
