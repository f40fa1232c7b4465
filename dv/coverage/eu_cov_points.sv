// Cover points of the test plan, bound into every top-level coverage build.
module eu_cov_points
  import eu_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,            // core reset at the pin
    input logic        rst_core_ni,       // core reset after the synchronizer
    input logic        tdm_rst_ni,
    input logic        capture_en_i,
    input eu_job_t     job_i,
    input logic        job_active_i,
    input logic        cpl_valid_i,
    input logic        cpl_ready_i,
    input eu_cpl_t     cpl_i,
    input irq_vec_t    irq_events_i,
    input eu_mode_t    mode_i,
    input frame_idx_t  commit_ptr_i,
    input logic        protect_valid_i,
    input logic        commit_refused_i,
    input eu_axi_req_t axi_req_i,
    input eu_axi_rsp_t axi_rsp_i
);

  localparam logic [35:0] RatioOne = 36'h1_0000_0000;
  localparam logic [35:0] RatioPercent = 36'h0_028F_5C29;  // 0.01 in 4.32
  localparam logic [35:0] RatioNearZero = 36'h0_0006_8DB9;  // 1e-4 in 4.32

  // JOB START
  logic     job_start;
  logic     job_active_q;
  logic     prev_valid_q;
  eu_mode_t prev_mode_q;
  logic     cpl_fire;
  logic     axi_busy;
  logic     axi_busy_q;

  assign job_start = job_active_i && !job_active_q;
  assign cpl_fire = cpl_valid_i && cpl_ready_i;
  assign axi_busy  = axi_req_i.aw_valid || axi_req_i.w_valid || axi_req_i.ar_valid
                     || axi_rsp_i.r_valid || axi_rsp_i.b_valid;

  always_ff @(posedge clk_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      job_active_q <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_mode_q  <= '0;
    end else begin
      job_active_q <= job_active_i;
      if (job_start) begin
        prev_valid_q <= 1'b1;
        prev_mode_q  <= job_i.mode;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    axi_busy_q <= axi_busy;
  end

  // MODES
  cover_n_smallest :
  cover property (@(posedge clk_i) job_start && job_i.mode.n_log2 == 4'd7);
  cover_n_middle :
  cover property (@(posedge clk_i) job_start && job_i.mode.n_log2 > 4'd7
                  && job_i.mode.n_log2 < 4'd13);
  cover_n_largest :
  cover property (@(posedge clk_i) job_start && job_i.mode.n_log2 == 4'd13);
  cover_osr_2 :
  cover property (@(posedge clk_i) job_start && job_i.mode.osr_log2 == 2'd1);
  cover_osr_4 :
  cover property (@(posedge clk_i) job_start && job_i.mode.osr_log2 == 2'd2);
  cover_guard_zp :
  cover property (@(posedge clk_i) job_start && !job_i.mode.cp_mode);
  cover_guard_cp :
  cover property (@(posedge clk_i) job_start && job_i.mode.cp_mode);
  cover_bpsk :
  cover property (@(posedge clk_i) job_start && job_i.mode.modulation == ModBpsk);
  cover_qpsk :
  cover property (@(posedge clk_i) job_start && job_i.mode.modulation == ModQpsk);
  cover_16qam :
  cover property (@(posedge clk_i) job_start && job_i.mode.modulation == Mod16Qam);
  cover_64qam :
  cover property (@(posedge clk_i) job_start && job_i.mode.modulation == Mod64Qam);
  cover_refine :
  cover property (@(posedge clk_i) job_start && job_i.mode.refine_enable);
  cover_mode_change :
  cover property (@(posedge clk_i) job_start && prev_valid_q
                  && (job_i.mode.n_log2 != prev_mode_q.n_log2
                      || job_i.mode.modulation != prev_mode_q.modulation
                      || job_i.mode.pre_len != prev_mode_q.pre_len));

  // SCALE
  // Only jobs that found their postamble carry a measured scale.
  cover_scale_zero :
  cover property (@(posedge clk_i) job_start && job_i.status == StatusOk
                  && job_i.ratio < RatioOne + RatioNearZero && job_i.ratio > RatioOne - RatioNearZero);
  cover_scale_plus_one_percent :
  cover property (@(posedge clk_i) job_start && job_i.status == StatusOk
                  && job_i.ratio >= RatioOne + RatioPercent - RatioNearZero);
  cover_scale_minus_one_percent :
  cover property (@(posedge clk_i) job_start && job_i.status == StatusOk
                  && job_i.ratio <= RatioOne - RatioPercent + RatioNearZero);

  // CHANNELS
  cover_flagged_hydrophone :
  cover property (@(posedge clk_i) job_start && job_i.chan_mask != job_i.mode.hydro_mask);

  // COMPLETION STATUS
  cover_status_ok :
  cover property (@(posedge clk_i) cpl_fire && cpl_i.status == StatusOk);
  cover_status_no_postamble :
  cover property (@(posedge clk_i) cpl_fire && cpl_i.status == StatusNoPostamble);
  cover_status_overrun :
  cover property (@(posedge clk_i) cpl_fire && cpl_i.status == StatusOverrun);
  cover_status_capture_gap :
  cover property (@(posedge clk_i) cpl_fire && cpl_i.status == StatusCaptureGap);
  cover_status_axi_error :
  cover property (@(posedge clk_i) cpl_fire && cpl_i.status == StatusAxiError);
  cover_status_aborted :
  cover property (@(posedge clk_i) cpl_fire && cpl_i.status == StatusAborted);
  cover_status_timeout :
  cover property (@(posedge clk_i) cpl_fire && cpl_i.status == StatusTimeout);

  // QUEUE, DESCRIPTORS AND COMMIT
  cover_queue_full :
  cover property (@(posedge clk_i) irq_events_i[IrqQueueFull]);
  cover_no_descriptor :
  cover property (@(posedge clk_i) irq_events_i[IrqNoDesc]);
  cover_commit_refused :
  cover property (@(posedge clk_i) commit_refused_i);

  // RING WRAP UNDER A CLAIM
  cover_ring_wrap_claimed :
  cover property (@(posedge clk_i) disable iff (!rst_core_ni)
                  protect_valid_i
                  && (commit_ptr_i >> mode_i.ring_log2) != ($past(
      commit_ptr_i
  ) >> mode_i.ring_log2));

  // RESETS IN MID-TRAFFIC
  cover_core_reset_in_traffic :
  cover property (@(posedge clk_i) !rst_ni && axi_busy_q);
  cover_tdm_reset_in_capture :
  cover property (@(posedge clk_i) !tdm_rst_ni && rst_core_ni && capture_en_i);

endmodule

bind eu_uam_rx eu_cov_points u_cov_points (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rst_core_ni     (rst_core_n),
    .tdm_rst_ni      (tdm_rst_ni),
    .capture_en_i    (capture_en),
    .job_i           (job),
    .job_active_i    (job_active),
    .cpl_valid_i     (cpl_valid),
    .cpl_ready_i     (cpl_ready),
    .cpl_i           (cpl),
    .irq_events_i    (irq_events),
    .mode_i          (mode),
    .commit_ptr_i    (commit_ptr),
    .protect_valid_i (protect_valid),
    .commit_refused_i(u_regs.refuse),
    .axi_req_i       (axi_req_o),
    .axi_rsp_i       (axi_rsp_i)
);
