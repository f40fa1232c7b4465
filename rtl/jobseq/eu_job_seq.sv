// Packet tracking, Doppler estimate, job queue, ring claims and job control.
module eu_job_seq
  import eu_pkg::*;
  import eu_job_seq_pkg::*;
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
    input  logic                  capture_off_i,         // CTRL.CAPTURE_EN clear
    input  logic                  capture_skip_i,        // first ADC frame discarded while off
    input  frame_idx_t            capture_next_index_i,  // first frame no taken frame owes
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
    output logic                  refine_no_peak_o,      // pass kept the coarse times
    output logic                  cpl_valid_o,
    input  logic                  cpl_ready_i,
    output eu_cpl_t               cpl_o,
    input  logic                  cpl_done_i,
    input  logic                  desc_error_i,
    output irq_vec_t              irq_events_o,
    output logic           [ 1:0] drop_o                 // packets lost in the cycle, 0 to 2
);

  // RESET RELEASE
  logic rst_n;

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned NumSlots = 2;  // one per detector packet slot
  localparam int unsigned Depth = Cfg.JobQueueDepth;
  localparam int unsigned NumClaims = NumSlots + Depth;
  localparam logic [35:0] RatioOne = 36'h1_0000_0000;

  // Outputs the preamble span reads ahead of t_pre, with the pass's own limit on the window.
  function automatic logic [15:0] pre_span(input eu_mode_t mode);
    return mode.refine_enable ? 16'(refine_window(mode, 12'(Cfg.RefineWinMax))) : '0;
  endfunction

  // CAPTURE STOP
  // A stop is the skip of a CAPTURE_EN stop or a capture gap, and G is the next index of its
  // cycle. Frames from G on follow the earlier ones after a break. Packets take the stop in its
  // own cycle, and the queue one cycle later, when it marks every job that reads G and with it
  // a record pushed in the stop's cycle. A stop while capture is off holds the burst of G in the
  // ring writer until capture resumes, so the queue also marks the head job that reads from
  // that burst on in every cycle while capture stays off.
  localparam int unsigned BurstLog2 = 3;

  logic       capture_off;
  logic       capture_resume;  // capture_off_i falls in this cycle
  logic       capture_stop;
  logic       held_next;
  logic       capture_held;  // stopped and still off
  frame_idx_t held_end;  // first frame of the held burst
  logic       queue_stop;
  frame_idx_t queue_stop_index;  // G, valid with queue_stop

  assign capture_resume = capture_off && !capture_off_i;
  assign capture_stop   = capture_skip_i || health_i.gap;
  assign held_next      = capture_off_i && (capture_held || capture_stop);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      capture_off      <= 1'b0;
      capture_held     <= 1'b0;
      held_end         <= '0;
      queue_stop       <= 1'b0;
      queue_stop_index <= '0;
    end else begin
      capture_off      <= capture_off_i;
      capture_held     <= held_next;
      queue_stop       <= capture_stop;
      queue_stop_index <= capture_next_index_i;
      if (held_next && !capture_held) begin
        held_end <= {capture_next_index_i[FrameIdxWidth-1:BurstLog2], BurstLog2'(0)};
      end
    end
  end

  // QUEUE HEAD AND CONTROL
  logic                       pop;
  logic                       job_start;
  logic                       reading_ahead;
  logic                       refine_update;
  eu_job_t                    refined_job;
  logic                       advance_apply;
  frame_idx_t                 advance_claim;
  logic                       head_valid;
  eu_job_t                    head_job;
  status_e                    head_status;
  logic                       head_claim_valid;
  frame_idx_t                 head_claim;
  logic        [        63:0] head_step;
  logic                       head_span_low;
  logic                       head_start_low;
  bank_use_t                  queue_banks;
  logic        [   Depth-1:0] queue_claim_valid;
  frame_idx_t  [   Depth-1:0] queue_claim_start;

  // OPEN PACKETS
  logic                       claim_added;
  logic        [NumSlots-1:0] slot_claim_valid;
  frame_idx_t  [NumSlots-1:0] slot_claim_start;
  bank_use_t                  slot_banks;
  logic                       close_est_start;
  time_t                      close_t_pre;
  time_t                      close_t_post;
  eu_mode_t                   close_mode;
  logic                       close_idle;
  logic                       any_closing;
  logic                       slot_release;
  logic                       evt_rejected;
  logic                       queue_full;
  logic                       push;
  eu_job_t                    new_job;
  logic                       close_span_low;  // the preamble span would read below frame 0
  logic                       close_start_low;  // the first block would read below frame 0

  // DOPPLER ESTIMATE
  // The closing packet and the running job's refinement share the estimator. A
  // closing packet goes first, and the recomputation starts only when no slot is
  // closing.
  logic                       rescale_est_start;
  time_t                      refined_t_pre;
  time_t                      refined_t_post;
  logic                       est_claimed;
  logic                       est_for_job;  // the running job's recomputation owns the result
  time_t                      est_t_pre_in;
  time_t                      est_t_post_in;
  eu_mode_t                   est_mode_in;
  logic        [        35:0] est_ratio_base;
  logic        [        15:0] est_span;
  logic        [        15:0] est_lead;

  logic                       est_start;
  logic                       est_busy;
  logic                       est_done;
  logic                       est_valid;
  logic        [        35:0] est_ratio;
  logic        [        35:0] est_rs_step;
  logic signed [        31:0] est_cd_step_in;
  logic signed [        31:0] est_cd_step_out;
  time_t                      est_t_pre;
  time_t                      est_t_post;
  logic        [        79:0] est_rs_start;
  logic        [        63:0] est_blk_step;
  frame_idx_t                 est_claim_end;
  frame_idx_t                 est_lead_start;

  eu_pkt_track #(
      .Cfg        (Cfg),
      .FilterGuard(FilterGuard)
  ) u_pkt_track (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .mode_i           (mode_i),
      .cycle_i          (cycle_i),
      .det_evt_i        (det_evt_i),
      .health_i         (health_i),
      .ring_drop_i      (ring_drop_i),
      .ring_drop_index_i(ring_drop_index_i),
      .ring_error_i     (ring_error_i),
      .capture_resume_i (capture_resume),
      .stop_i           (capture_stop),
      .stop_skip_i      (capture_skip_i),
      .stop_index_i     (capture_next_index_i),
      .protect_valid_i  (protect_valid_o),
      .protect_ptr_i    (protect_ptr_o),
      .claim_added_o    (claim_added),
      .claim_valid_o    (slot_claim_valid),
      .claim_start_o    (slot_claim_start),
      .banks_o          (slot_banks),
      .est_start_o      (close_est_start),
      .est_t_pre_o      (close_t_pre),
      .est_t_post_o     (close_t_post),
      .est_mode_o       (close_mode),
      .est_claimed_i    (est_claimed),
      .est_for_job_i    (est_for_job),
      .est_done_i       (est_done),
      .est_valid_i      (est_valid),
      .est_ratio_i      (est_ratio),
      .est_rs_step_i    (est_rs_step),
      .est_cd_step_in_i (est_cd_step_in),
      .est_cd_step_out_i(est_cd_step_out),
      .est_t_pre_i      (est_t_pre),
      .est_t_post_i     (est_t_post),
      .est_rs_start_i   (est_rs_start),
      .est_claim_end_i  (est_claim_end),
      .est_lead_start_i (est_lead_start),
      .close_idle_o     (close_idle),
      .closing_o        (any_closing),
      .release_o        (slot_release),
      .rejected_o       (evt_rejected),
      .queue_full_i     (queue_full),
      .push_o           (push),
      .job_o            (new_job),
      .span_low_o       (close_span_low),
      .start_low_o      (close_start_low)
  );

  assign est_start   = close_est_start || rescale_est_start;
  assign est_claimed = est_busy || est_start;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      est_for_job <= 1'b0;
    end else if (close_est_start) begin
      est_for_job <= 1'b0;
    end else if (rescale_est_start) begin
      est_for_job <= 1'b1;
    end
  end

  always_comb begin
    est_t_pre_in   = close_t_pre;
    est_t_post_in  = close_t_post;
    est_mode_in    = close_mode;
    est_ratio_base = RatioOne;
    est_span       = post_span(close_mode, 12'(Cfg.RefineWinMax));
    est_lead       = pre_span(close_mode);
    if (rescale_est_start) begin
      est_t_pre_in   = refined_t_pre;
      est_t_post_in  = refined_t_post;
      est_mode_in    = head_job.mode;
      est_ratio_base = head_job.ratio;
      est_span       = '0;
      est_lead       = '0;
    end
  end

  eu_doppler_est #(
      .Cfg(Cfg)
  ) u_doppler_est (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .start_i      (est_start),
      .t_pre_i      (est_t_pre_in),
      .t_post_i     (est_t_post_in),
      .mode_i       (est_mode_in),
      .margin_i     (8'(read_ahead(est_mode_in))),
      .back_i       (8'(read_back(est_mode_in))),
      .ratio_base_i (est_ratio_base),
      .span_i       (est_span),
      .lead_i       (est_lead),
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
      .claim_end_o  (est_claim_end),
      .lead_start_o (est_lead_start)
  );

  // JOB QUEUE
  eu_job_queue #(
      .Cfg(Cfg)
  ) u_job_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .push_i            (push),
      .job_i             (new_job),
      .blk_step_i        (est_blk_step),
      .span_low_i        (close_span_low),
      .start_low_i       (close_start_low),
      .pop_i             (pop),
      .running_i         (job_active_o),
      .start_i           (job_start),
      .reading_ahead_i   (reading_ahead),
      .ring_drop_i       (ring_drop_i),
      .ring_drop_index_i (ring_drop_index_i),
      .ring_error_i      (ring_error_i),
      .commit_ptr_i      (commit_ptr_i),
      .stop_i            (queue_stop),
      .stop_index_i      (queue_stop_index),
      .held_i            (capture_held),
      .held_end_i        (held_end),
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
      .head_start_low_o  (head_start_low),
      .claim_valid_o     (queue_claim_valid),
      .claim_start_o     (queue_claim_start),
      .bank_use_o        (queue_banks)
  );

  // JOB CONTROL
  job_state_e        job_state;
  logic              watchdog_expired;
  logic              no_desc;
  logic              sched_clear;
  logic              sched_enable;
  logic       [15:0] sched_blocks_done;
  logic              sched_finished;
  logic              sched_drained;
  logic              sched_axi_error;
  logic              sched_rs_advance;

  eu_job_ctrl #(
      .Cfg        (Cfg),
      .FilterGuard(FilterGuard)
  ) u_job_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .head_valid_i       (head_valid),
      .head_job_i         (head_job),
      .head_status_i      (head_status),
      .head_span_low_i    (head_span_low),
      .head_start_low_i   (head_start_low),
      .commit_ptr_i       (commit_ptr_i),
      .desc_valid_i       (desc_valid_i),
      .desc_i             (desc_i),
      .desc_error_i       (desc_error_i),
      .desc_take_o        (desc_take_o),
      .host_abort_i       (host_abort_i),
      .state_o            (job_state),
      .watchdog_expired_o (watchdog_expired),
      .job_start_o        (job_start),
      .reading_ahead_o    (reading_ahead),
      .pop_o              (pop),
      .job_o              (job_o),
      .job_active_o       (job_active_o),
      .job_abort_o        (job_abort_o),
      .no_desc_o          (no_desc),
      .refine_req_valid_o (refine_req_valid_o),
      .refine_req_ready_i (refine_req_ready_i),
      .refine_rsp_valid_i (refine_rsp_valid_i),
      .refine_rsp_i       (refine_rsp_i),
      .refine_busy_i      (refine_busy_i),
      .refine_no_peak_o   (refine_no_peak_o),
      .refine_update_o    (refine_update),
      .refined_job_o      (refined_job),
      .close_idle_i       (close_idle),
      .closing_i          (any_closing),
      .est_claimed_i      (est_claimed),
      .est_for_job_i      (est_for_job),
      .est_start_o        (rescale_est_start),
      .est_t_pre_o        (refined_t_pre),
      .est_t_post_o       (refined_t_post),
      .est_done_i         (est_done),
      .est_valid_i        (est_valid),
      .est_ratio_i        (est_ratio),
      .est_rs_step_i      (est_rs_step),
      .est_cd_step_in_i   (est_cd_step_in),
      .est_cd_step_out_i  (est_cd_step_out),
      .est_t_pre_i        (est_t_pre),
      .est_t_post_i       (est_t_post),
      .est_rs_start_i     (est_rs_start),
      .est_claim_end_i    (est_claim_end),
      .sched_enable_o     (sched_enable),
      .sched_blocks_done_i(sched_blocks_done),
      .sched_finished_i   (sched_finished),
      .sched_drained_i    (sched_drained),
      .sched_axi_error_i  (sched_axi_error),
      .cpl_valid_o        (cpl_valid_o),
      .cpl_ready_i        (cpl_ready_i),
      .cpl_o              (cpl_o),
      .cpl_done_i         (cpl_done_i)
  );

  // The scheduler is cleared as a job leaves, so the completion of a job
  // that never ran reports no blocks.
  assign sched_clear = pop;

  // BLOCK SCHEDULER
  eu_blk_sched #(
      .Cfg(Cfg)
  ) u_blk_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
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
  eu_claim_adv #(
      .Cfg        (Cfg),
      .FilterGuard(FilterGuard)
  ) u_claim_adv (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .job_start_i       (job_start),
      .head_job_i        (head_job),
      .head_blk_step_i   (head_step),
      .head_claim_valid_i(head_claim_valid),
      .head_claim_i      (head_claim),
      .refine_update_i   (refine_update),
      .refined_start_i   (est_rs_start),
      .rs_advance_i      (sched_rs_advance),
      .advance_o         (advance_apply),
      .claim_o           (advance_claim)
  );

  // PROTECTION POINTER
  logic       [NumClaims-1:0] claim_valid;
  frame_idx_t [NumClaims-1:0] claim_start;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      claim_valid[s] = slot_claim_valid[s];
      claim_start[s] = slot_claim_start[s];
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
      .rst_ni         (rst_n),
      .added_i        (claim_added),
      .valid_i        (claim_valid),
      .start_i        (claim_start),
      .protect_valid_o(protect_valid_o),
      .protect_ptr_o  (protect_ptr_o)
  );

  assign claims_held_o = protect_valid_o;

  // TABLE BANKS IN USE
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      bank_use_o <= '0;
    end else begin
      bank_use_o <= queue_banks | slot_banks;
    end
  end

  // INTERRUPT CAUSES
  // A packet can close into a full queue in the cycle that a DetDrop or a refused preamble
  // arrives, so the drop count reaches two while the interrupt stays one pulse.
  irq_vec_t       irq_next;
  ch_mask_t       health_flags_seen;
  logic           gap_seen;
  logic           queue_drop;
  logic           entry_drop;
  logic     [1:0] drop_next;

  assign queue_drop = slot_release && queue_full;
  assign entry_drop = evt_rejected || (det_evt_i.valid && det_evt_i.kind == DetDrop);
  assign drop_next  = 2'(queue_drop) + 2'(entry_drop);

  always_comb begin
    irq_next = '0;
    irq_next[IrqJobDone] = pop;
    irq_next[IrqJobError] = pop && job_o.status != StatusOk;
    irq_next[IrqNoPost] = pop && job_o.status == StatusNoPostamble;
    irq_next[IrqNoDesc] = no_desc;
    irq_next[IrqOverrun] = ring_drop_i;
    irq_next[IrqCaptureGap] = health_i.gap && !gap_seen;
    irq_next[IrqHealth] = |((health_i.dead | health_i.clip) & ~health_flags_seen);
    irq_next[IrqQueueFull] = queue_drop || entry_drop;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_events_o      <= '0;
      drop_o            <= '0;
      health_flags_seen <= '0;
      gap_seen          <= 1'b0;
    end else begin
      irq_events_o      <= irq_next;
      drop_o            <= drop_next;
      health_flags_seen <= health_i.dead | health_i.clip;
      gap_seen          <= health_i.gap;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  no_commands_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    job_state == JobIdle |-> !(rs_cmd_valid_o || cfo_cmd_valid_o || omp_cmd_valid_o
                               || comb_cmd_valid_o));
  no_commands_during_pass :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    job_state inside {JobRefine, JobRescale} |-> !(rs_cmd_valid_o || cfo_cmd_valid_o
                                                  || omp_cmd_valid_o || comb_cmd_valid_o));
  estimator_free :
  assert property (@(posedge clk_i) disable iff (!rst_n) est_start |-> !est_busy);
  one_estimator_owner :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(close_est_start && rescale_est_start));
  drops_raise_queue_full :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (drop_o != '0) == irq_events_o[IrqQueueFull]);
  skip_only_while_off :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    capture_skip_i |-> capture_off_i || capture_off);
  next_index_grows :
  assert property (@(posedge clk_i) disable iff (!rst_n) capture_next_index_i >= queue_stop_index);
  held_while_off :
  assert property (@(posedge clk_i) disable iff (!rst_n) capture_held |-> capture_off);
  held_end_below_stop :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    capture_held |-> held_end <= queue_stop_index);
  no_block_below_frame_zero :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    rs_cmd_valid_o && rs_cmd_o.first |-> !read_below_zero(
      job_o.rs_start[79:32], read_back(job_o.mode)
  ));
`endif

endmodule
