// Job control: descriptor binding, refinement pass, run, drain and completion of the head job.
module eu_job_ctrl
  import eu_pkg::*;
  import eu_job_seq_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault,
    parameter int unsigned FilterGuard = 4  // frames kept beyond half the resampler taps
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  head_valid_i,
    input  eu_job_t               head_job_i,
    input  status_e               head_status_i,
    input  logic                  head_span_low_i,
    input  logic                  head_start_low_i,
    input  frame_idx_t            commit_ptr_i,
    input  logic                  desc_valid_i,
    input  eu_desc_t              desc_i,
    input  logic                  desc_error_i,
    output logic                  desc_take_o,
    input  logic                  host_abort_i,
    output job_state_e            state_o,
    output logic                  watchdog_expired_o,
    output logic                  job_start_o,
    output logic                  reading_ahead_o,      // the head may read uncommitted frames
    output logic                  pop_o,
    output eu_job_t               job_o,
    output logic                  job_active_o,
    output logic                  job_abort_o,
    output logic                  no_desc_o,
    output logic                  refine_req_valid_o,
    input  logic                  refine_req_ready_i,
    input  logic                  refine_rsp_valid_i,
    input  eu_refine_rsp_t        refine_rsp_i,
    input  logic                  refine_busy_i,
    output logic                  refine_no_peak_o,
    output logic                  refine_update_o,
    output eu_job_t               refined_job_o,
    input  logic                  close_idle_i,
    input  logic                  closing_i,
    input  logic                  est_claimed_i,
    input  logic                  est_for_job_i,
    output logic                  est_start_o,
    output time_t                 est_t_pre_o,
    output time_t                 est_t_post_o,
    input  logic                  est_done_i,
    input  logic                  est_valid_i,
    input  logic           [35:0] est_ratio_i,
    input  logic           [35:0] est_rs_step_i,
    input  logic signed    [31:0] est_cd_step_in_i,
    input  logic signed    [31:0] est_cd_step_out_i,
    input  time_t                 est_t_pre_i,
    input  time_t                 est_t_post_i,
    input  logic           [79:0] est_rs_start_i,
    input  frame_idx_t            est_claim_end_i,
    output logic                  sched_enable_o,
    input  logic           [15:0] sched_blocks_done_i,
    input  logic                  sched_finished_i,
    input  logic                  sched_drained_i,
    input  logic                  sched_axi_error_i,
    output logic                  cpl_valid_o,
    input  logic                  cpl_ready_i,
    output eu_cpl_t               cpl_o,
    input  logic                  cpl_done_i
);

  status_e           run_status;
  addr_t             run_scratch_base;
  logic       [31:0] run_scratch_size;
  logic              no_desc_raised;
  job_state_e        job_state;
  logic       [31:0] watchdog_count;
  logic              watchdog_expired;
  logic              cpl_sent;
  logic              stop_request;
  logic              head_ready;
  logic              head_marked;  // the queue marked the running job

  logic              refine_taken;  // request accepted, response still due
  logic              rescale_started;
  logic              rescale_done;
  logic              rescale_start_low;  // recomputed start below half the prototype

  always_comb begin
    job_o              = head_job_i;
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

  // A job with the pass starts once the blocks' samples are in the ring. Its postamble span
  // reaches W_r samples further, and the resampler waits on the committed pointer for those
  // frames, so the preamble span is worked on while they arrive. The compare is registered,
  // and a pop clears it, so it always belongs to the present head.
  frame_idx_t head_data_end;
  logic       head_data_in;

  assign head_data_end = head_job_i.t_post[TimeWidth-1:TimeFracWidth] + filter_margin(
      head_job_i.mode, FilterGuard
  ) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_data_in <= 1'b0;
    end else begin
      head_data_in <= head_valid_i && !pop_o && (commit_ptr_q >= head_data_end);
    end
  end

  assign head_ready = head_valid_i && (head_status_i != StatusOk
      || (head_job_i.mode.refine_enable ? head_data_in : commit_ptr_q >= head_job_i.claim_end));
  assign job_start_o = (job_state == JobIdle) && head_ready && desc_valid_i && !desc_error_i;
  assign pop_o = (job_state == JobWait) && cpl_done_i;

  // The descriptor is taken in the cycle its fields are copied.
  assign desc_take_o = job_start_o;

  // Only the pass reads frames that may not be committed yet, the postamble span.
  assign reading_ahead_o = (job_state == JobRefine) || (job_start_o && head_status_i == StatusOk
      && head_job_i.mode.refine_enable && !head_span_low_i);
  assign head_marked = (job_state inside {JobRefine, JobRescale, JobRun})
                       && head_status_i != StatusOk;

  assign no_desc_o = (job_state == JobIdle) && head_ready && !desc_valid_i && !desc_error_i
                     && !no_desc_raised;

  assign watchdog_expired = (head_job_i.mode.job_watchdog != '0)
                            && (watchdog_count >= head_job_i.mode.job_watchdog);

  // REFINEMENT PASS
  // The recomputed values are judged one cycle after the estimator's done, from registered
  // compares. A refined first block read below frame 0, or a refined claim end beyond the coarse
  // one, leaves the coarse values in place, so a job whose pass has answered reads only
  // committed frames. A closing packet can start the estimator in the cycle after its done at
  // the earliest, and its outputs change a cycle after that.
  logic       rescale_est_done;
  logic       rescale_end_high;  // recomputed claim end beyond the coarse one
  logic       rescale_kept;
  frame_idx_t rescale_start_frame;

  assign rescale_start_frame = est_rs_start_i[79:32];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescale_est_done  <= 1'b0;
      rescale_start_low <= 1'b0;
      rescale_end_high  <= 1'b0;
    end else begin
      rescale_est_done  <= rescale_started && est_done_i && est_for_job_i;
      rescale_start_low <= read_below_zero(rescale_start_frame, read_back(head_job_i.mode));
      rescale_end_high  <= est_claim_end_i > head_job_i.claim_end;
    end
  end

  assign rescale_done = (job_state == JobRescale) && rescale_est_done;
  assign rescale_kept = rescale_start_low || rescale_end_high;
  assign refine_update_o = rescale_done && est_valid_i && !rescale_kept && !stop_request;

  // Refined times replace the coarse ones. They still carry the sweep bias of the
  // scale left over after the coarse pass, which the estimator removes.
  always_comb begin
    refined_job_o             = head_job_i;
    refined_job_o.t_pre       = est_t_pre_i;
    refined_job_o.t_post      = est_t_post_i;
    refined_job_o.ratio       = est_ratio_i;
    refined_job_o.rs_step     = est_rs_step_i;
    refined_job_o.rs_start    = est_rs_start_i;
    refined_job_o.cd_step_in  = est_cd_step_in_i;
    refined_job_o.cd_step_out = est_cd_step_out_i;
    refined_job_o.claim_end   = est_claim_end_i;
  end

  // JOB STATE
  // The state decodes that leave the unit are taken from the next state into their own flops,
  // so they change on the same edge as the state. The request valid alone sees a stop one cycle
  // late, because the stop inputs of the next cycle are not known. A request taken in the cycle
  // of a stop is answered by the pass, and the drain waits for that answer.
  job_state_e        job_state_d;
  status_e           run_status_d;
  addr_t             run_scratch_base_d;
  logic       [31:0] run_scratch_size_d;
  logic              no_desc_raised_d;
  logic       [31:0] watchdog_count_d;
  logic              cpl_sent_d;
  logic              refine_taken_d;
  logic              rescale_started_d;
  logic              est_start_d;
  time_t             est_t_pre_d;
  time_t             est_t_post_d;
  logic              refine_no_peak_d;

  always_comb begin
    job_state_d        = job_state;
    run_status_d       = run_status;
    run_scratch_base_d = run_scratch_base;
    run_scratch_size_d = run_scratch_size;
    no_desc_raised_d   = no_desc_raised;
    watchdog_count_d   = watchdog_count;
    cpl_sent_d         = cpl_sent;
    refine_taken_d     = refine_taken;
    rescale_started_d  = rescale_started;
    est_start_d        = 1'b0;
    est_t_pre_d        = est_t_pre_o;
    est_t_post_d       = est_t_post_o;
    refine_no_peak_d   = 1'b0;

    unique case (job_state)
      JobIdle: begin
        if (job_start_o) begin
          run_status_d       = head_status_i;
          run_scratch_base_d = desc_i.scratch_addr;
          run_scratch_size_d = desc_i.scratch_size;
          no_desc_raised_d   = 1'b0;
          watchdog_count_d   = '0;
          cpl_sent_d         = 1'b0;
          refine_taken_d     = 1'b0;
          rescale_started_d  = 1'b0;
          if (head_status_i != StatusOk) begin
            job_state_d = JobCpl;
          end else if (head_job_i.mode.refine_enable && head_span_low_i) begin
            // A span read below frame 0 would wrap to a frame near 2^48 and wait on the
            // committed pointer for ever, so the job skips the pass.
            refine_no_peak_d = 1'b1;
            job_state_d      = JobRun;
          end else if (head_job_i.mode.refine_enable) begin
            job_state_d = JobRefine;
          end else begin
            job_state_d = JobRun;
          end
        end else if (head_ready && !desc_valid_i && !desc_error_i) begin
          no_desc_raised_d = 1'b1;
        end
      end

      // A stop withdraws a request not yet taken. Once taken, the pass answers
      // exactly once, and the drain waits for that answer.
      JobRefine: begin
        watchdog_count_d = watchdog_count + 1'b1;
        if (refine_req_valid_o && refine_req_ready_i) begin
          refine_taken_d = 1'b1;
        end
        if (refine_rsp_valid_i) begin
          refine_taken_d = 1'b0;
          est_t_pre_d = refine_rsp_i.t_pre;
          est_t_post_d = refine_rsp_i.t_post;
          if (refine_rsp_i.status == RefineAxiError) begin
            run_status_d = StatusAxiError;
            job_state_d  = JobCpl;
          end else if (refine_rsp_i.status == RefineAborted || host_abort_i) begin
            run_status_d = StatusAborted;
            job_state_d  = JobCpl;
          end else if (watchdog_expired) begin
            run_status_d = StatusTimeout;
            job_state_d  = JobCpl;
          end else if (head_marked) begin
            run_status_d = head_status_i;
            job_state_d  = JobCpl;
          end else if (refine_rsp_i.status == RefineOk) begin
            job_state_d = JobRescale;
          end else begin
            refine_no_peak_d = 1'b1;
            job_state_d      = head_start_low_i ? JobCpl : JobRun;
            if (head_start_low_i) begin
              run_status_d = StatusOverrun;
            end
          end
        end else if (host_abort_i) begin
          run_status_d = StatusAborted;
          job_state_d  = JobDrain;
        end else if (watchdog_expired) begin
          run_status_d = StatusTimeout;
          job_state_d  = JobDrain;
        end else if (head_marked) begin
          run_status_d = head_status_i;
          job_state_d  = JobDrain;
        end
      end

      // M, the scale, the start and the carrier steps again from the refined times
      JobRescale: begin
        watchdog_count_d = watchdog_count + 1'b1;
        if (host_abort_i) begin
          run_status_d = StatusAborted;
          job_state_d  = JobCpl;
        end else if (watchdog_expired) begin
          run_status_d = StatusTimeout;
          job_state_d  = JobCpl;
        end else if (head_marked) begin
          run_status_d = head_status_i;
          job_state_d  = JobCpl;
        end else if (rescale_done && est_valid_i && !rescale_kept) begin
          job_state_d = JobRun;
        end else if (rescale_done) begin
          // The coarse values stay, and with them a first block that may read below frame 0.
          refine_no_peak_d = 1'b1;
          job_state_d      = head_start_low_i ? JobCpl : JobRun;
          if (head_start_low_i) begin
            run_status_d = StatusOverrun;
          end
        end else if (!rescale_started && close_idle_i && !closing_i && !est_claimed_i) begin
          est_start_d       = 1'b1;
          rescale_started_d = 1'b1;
        end
      end

      JobRun: begin
        watchdog_count_d = watchdog_count + 1'b1;
        if (sched_finished_i && sched_drained_i) begin
          job_state_d = JobCpl;
        end else if (host_abort_i) begin
          run_status_d = StatusAborted;
          job_state_d  = JobDrain;
        end else if (sched_axi_error_i) begin
          run_status_d = StatusAxiError;
          job_state_d  = JobDrain;
        end else if (watchdog_expired) begin
          run_status_d = StatusTimeout;
          job_state_d  = JobDrain;
        end else if (head_marked) begin
          run_status_d = head_status_i;
          job_state_d  = JobDrain;
        end
      end

      // Units see job_abort_o until every command they took has its done.
      JobDrain: begin
        if (refine_rsp_valid_i) begin
          refine_taken_d = 1'b0;
        end
        if (sched_drained_i && !refine_taken && !refine_busy_i) begin
          job_state_d = JobCpl;
        end
      end

      JobCpl: begin
        if (cpl_ready_i) begin
          cpl_sent_d  = 1'b1;
          job_state_d = JobWait;
        end
      end

      JobWait: begin
        if (cpl_done_i) begin
          job_state_d = JobIdle;
        end
      end

      default: job_state_d = JobIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state          <= JobIdle;
      run_status         <= StatusOk;
      run_scratch_base   <= '0;
      run_scratch_size   <= '0;
      no_desc_raised     <= 1'b0;
      watchdog_count     <= '0;
      cpl_sent           <= 1'b0;
      refine_taken       <= 1'b0;
      rescale_started    <= 1'b0;
      est_start_o        <= 1'b0;
      est_t_pre_o        <= '0;
      est_t_post_o       <= '0;
      refine_no_peak_o   <= 1'b0;
      job_active_o       <= 1'b0;
      job_abort_o        <= 1'b0;
      cpl_valid_o        <= 1'b0;
      refine_req_valid_o <= 1'b0;
    end else begin
      job_active_o       <= (job_state_d != JobIdle);
      job_abort_o        <= (job_state_d == JobDrain);
      cpl_valid_o        <= (job_state_d == JobCpl);
      refine_req_valid_o <= (job_state_d == JobRefine) && !refine_taken_d && !stop_request;
      job_state          <= job_state_d;
      run_status         <= run_status_d;
      run_scratch_base   <= run_scratch_base_d;
      run_scratch_size   <= run_scratch_size_d;
      no_desc_raised     <= no_desc_raised_d;
      watchdog_count     <= watchdog_count_d;
      cpl_sent           <= cpl_sent_d;
      refine_taken       <= refine_taken_d;
      rescale_started    <= rescale_started_d;
      est_start_o        <= est_start_d;
      est_t_pre_o        <= est_t_pre_d;
      est_t_post_o       <= est_t_post_d;
      refine_no_peak_o   <= refine_no_peak_d;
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
    cpl_o.blocks     = sched_blocks_done_i;
    cpl_o.post_cycle = job_o.post_cycle;
    cpl_o.chan_mask  = job_o.chan_mask;
  end

  // Issue nothing in the cycle that a stop is seen.
  assign stop_request       = host_abort_i || sched_axi_error_i || watchdog_expired || head_marked;
  assign sched_enable_o     = (job_state == JobRun) && !stop_request;

  assign state_o            = job_state;
  assign watchdog_expired_o = watchdog_expired;

  // ASSERTIONS
`ifndef SYNTHESIS
  cpl_after_last_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid_o && run_status == StatusOk |-> sched_finished_i && sched_drained_i);
  cpl_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> sched_drained_i);
  cpl_once_per_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> !cpl_sent);
  cpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ));
  start_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_o && head_status_i == StatusOk |->
      commit_ptr_i >= (head_job_i.mode.refine_enable ? head_data_end : head_job_i.claim_end));
  pass_only_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refine_req_valid_o |-> head_job_i.mode.refine_enable && run_status == StatusOk);
  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refine_req_valid_o && !refine_req_ready_i && !stop_request |=> refine_req_valid_o);
  request_withdrawn_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_request |=> !refine_req_valid_o);
  registered_decodes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_active_o == (job_state != JobIdle) && job_abort_o == (job_state == JobDrain)
    && cpl_valid_o == (job_state == JobCpl));
  request_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refine_req_valid_o |-> job_state == JobRefine && !refine_taken);
  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refine_rsp_valid_i |-> refine_taken && job_state inside {JobRefine, JobDrain});
  no_completion_before_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid_o |-> !refine_taken);
  no_pass_below_frame_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refine_req_valid_o |-> !head_span_low_i);
  low_span_skipped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_o && head_status_i == StatusOk && head_job_i.mode.refine_enable && head_span_low_i
    |=> job_state == JobRun && refine_no_peak_o);
  no_update_past_claim_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refine_update_o |-> est_claim_end_i <= head_job_i.claim_end);
  no_update_below_frame_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refine_update_o |-> !read_below_zero(
      rescale_start_frame, read_back(head_job_i.mode)
  ));
  low_start_ends_at_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_o && head_status_i == StatusOk
    |-> !(head_start_low_i && (!head_job_i.mode.refine_enable || head_span_low_i)));
`endif

endmodule
