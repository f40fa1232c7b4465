// Eight-hydrophone OFDM receiver baseband, TDM pins to LLRs in memory.
module eu_uam_rx
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault,
    parameter type apb_req_t = eu_apb_req_t,
    parameter type apb_rsp_t = eu_apb_rsp_t,
    parameter type axi_req_t = eu_axi_req_t,
    parameter type axi_rsp_t = eu_axi_rsp_t,
    parameter type mem_req_t = eu_mem_req_t,
    parameter type mem_rsp_t = eu_mem_rsp_t
) (
    // core clock, also APB and AXI
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // TDM lines
    input  logic                           tdm_bclk_i,
    input  logic                           tdm_rst_ni,
    input  logic                           tdm_fsync_i,
    input  logic     [Cfg.NumTdmLines-1:0] tdm_data_i,
    // host
    input  apb_req_t                       apb_req_i,
    output apb_rsp_t                       apb_rsp_o,
    output axi_req_t                       axi_req_o,
    input  axi_rsp_t                       axi_rsp_i,
    output logic                           irq_o
);

  // RESET SYNCHRONIZATION
  // Every unit releases rst_core_n through one more flop of its own, so the
  // net reaches one flop per unit. The top's own flops do the same to count
  // from the same edge.
  logic rst_core_n;
  logic rst_n;

  eu_rst_sync u_rst_sync_core (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_core_n)
  );

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync_top (
      .clk_i (clk_i),
      .rst_ni(rst_core_n),
      .rst_no(rst_n)
  );

  // SHARED WIRES
  eu_mode_t            mode;
  logic                capture_en;
  logic                det_en;
  eu_tbl_wr_t          tbl_wr;
  bank_use_t           bank_use;
  logic                claims_held;
  logic                boundary;
  logic                host_abort;
  irq_vec_t            irq_events;
  irq_vec_t            seq_irq;
  logic         [ 1:0] seq_drops;  // packets lost in the cycle

  logic                bb_valid;
  eu_bb_frame_t        bb_frame;
  logic                bb_skip;
  frame_idx_t          bb_next_index;
  eu_health_t          health;
  logic         [31:0] capture_gaps;

  frame_idx_t          commit_ptr;
  logic                protect_valid;
  frame_idx_t          protect_ptr;
  logic                ring_drop;
  frame_idx_t          ring_drop_index;
  logic                ring_error;

  eu_det_evt_t         det_evt;

  eu_desc_t            desc;
  logic                desc_valid;
  logic                desc_take;
  logic                desc_error;
  logic                desc_failed;
  logic         [15:0] desc_head;
  addr_t               desc_base;
  logic         [15:0] desc_count;
  logic         [15:0] desc_tail;
  logic                desc_clear;

  eu_cpl_t             cpl;
  logic                cpl_valid;
  logic                cpl_ready;
  logic                cpl_done;

  eu_job_t             job;
  logic                job_active;
  logic                job_abort;

  eu_blk_cmd_t rs_cmd, cfo_cmd, omp_cmd, comb_cmd;
  logic rs_cmd_valid, cfo_cmd_valid, omp_cmd_valid, comb_cmd_valid;
  logic rs_cmd_ready, cfo_cmd_ready, omp_cmd_ready, comb_cmd_ready;
  eu_blk_done_t rs_done, cfo_done, omp_done, comb_done;
  logic rs_done_valid, cfo_done_valid, omp_done_valid, comb_done_valid;

  eu_map_req_t map_req_cfo, map_req_comb;
  eu_map_rsp_t map_rsp_cfo, map_rsp_comb;

  eu_fft_req_t fft_req_cfo, fft_req_omp, fft_req_refine, fft_req_a;
  eu_fft_rsp_t fft_rsp_cfo, fft_rsp_omp, fft_rsp_refine, fft_rsp_a;

  eu_llr_beat_t                    llr_beat;
  logic                            llr_ready;
  eu_cir_entry_t                   cir_entry;
  logic                            cir_ready;
  logic                            stats_valid;
  eu_blk_stats_t                   stats;
  logic                            stats_ready;
  logic                            snap_valid;
  logic          [           63:0] snap_data;
  logic                            snap_ready;

  mem_req_t      [NumMemPorts-1:0] mem_req;
  mem_rsp_t      [NumMemPorts-1:0] mem_rsp;

  logic          [           63:0] cycle_count;

  // FREE-RUNNING CYCLE COUNTER
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 64'd1;
    end
  end

  // REFINEMENT PASS
  logic refine_req_valid;
  logic refine_req_ready;
  logic refine_rsp_valid;
  logic refine_busy;
  eu_refine_rsp_t refine_rsp;
  logic refine_no_peak;
  logic span_valid;
  logic span_ready;
  eu_rs_span_t span;
  logic point_valid;
  logic point_ready;
  eu_rs_point_t point;
  logic span_done;
  logic span_error;
  eu_ref_rd_req_t ref_req;
  eu_ref_rd_rsp_t ref_rsp;

  // REGISTERS
  eu_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .mode_o          (mode),
      .capture_en_o    (capture_en),
      .det_en_o        (det_en),
      .boundary_i      (boundary),
      .claims_held_i   (claims_held),
      .bank_use_i      (bank_use),
      .tbl_wr_o        (tbl_wr),
      .map_req_a_i     (map_req_cfo),
      .map_rsp_a_o     (map_rsp_cfo),
      .map_req_b_i     (map_req_comb),
      .map_rsp_b_o     (map_rsp_comb),
      .desc_base_o     (desc_base),
      .desc_count_o    (desc_count),
      .desc_tail_o     (desc_tail),
      .desc_head_i     (desc_head),
      .desc_clear_o    (desc_clear),
      .abort_o         (host_abort),
      .health_i        (health),
      .capture_gaps_i  (capture_gaps),
      .commit_ptr_i    (commit_ptr),
      .job_active_i    (job_active),
      .job_i           (job),
      .refine_no_peak_i(refine_no_peak),
      .ring_drop_i     (ring_drop),
      .packet_drop_i   (seq_drops),
      .irq_events_i    (irq_events),
      .irq_o           (irq_o)
  );

  // STREAMING HALF
  eu_capture #(
      .Cfg(Cfg)
  ) u_capture (
      .tdm_bclk_i     (tdm_bclk_i),
      .tdm_rst_ni     (tdm_rst_ni),
      .tdm_fsync_i    (tdm_fsync_i),
      .tdm_data_i     (tdm_data_i),
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .enable_i       (capture_en),
      .mode_i         (mode),
      .tbl_wr_i       (tbl_wr),
      .bb_valid_o     (bb_valid),
      .bb_frame_o     (bb_frame),
      .bb_skip_o      (bb_skip),
      .bb_next_index_o(bb_next_index),
      .health_o       (health),
      .gap_count_o    (capture_gaps)
  );

  eu_ring_wr #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_ring_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .mode_i         (mode),
      .bb_valid_i     (bb_valid),
      .bb_frame_i     (bb_frame),
      .mem_req_o      (mem_req[MemRingWr]),
      .mem_rsp_i      (mem_rsp[MemRingWr]),
      .commit_ptr_o   (commit_ptr),
      .protect_valid_i(protect_valid),
      .protect_ptr_i  (protect_ptr),
      .drop_o         (ring_drop),
      .drop_index_o   (ring_drop_index),
      .error_o        (ring_error)
  );

  eu_detector #(
      .Cfg(Cfg)
  ) u_detector (
      .clk_i     (clk_i),
      .rst_ni    (rst_core_n),
      .enable_i  (det_en),
      .mode_i    (mode),
      .tbl_wr_i  (tbl_wr),
      .bb_valid_i(bb_valid),
      .bb_frame_i(bb_frame),
      .evt_o     (det_evt),
      .boundary_o(boundary),
      .ref_req_i (ref_req),
      .ref_rsp_o (ref_rsp)
  );

  eu_job_seq #(
      .Cfg(Cfg)
  ) u_job_seq (
      .clk_i               (clk_i),
      .rst_ni              (rst_core_n),
      .mode_i              (mode),
      .cycle_i             (cycle_count),
      .det_evt_i           (det_evt),
      .health_i            (health),
      .ring_drop_i         (ring_drop),
      .ring_drop_index_i   (ring_drop_index),
      .ring_error_i        (ring_error),
      .commit_ptr_i        (commit_ptr),
      .capture_off_i       (!capture_en),
      .capture_skip_i      (bb_skip),
      .capture_next_index_i(bb_next_index),
      .protect_valid_o     (protect_valid),
      .protect_ptr_o       (protect_ptr),
      .claims_held_o       (claims_held),
      .bank_use_o          (bank_use),
      .desc_valid_i        (desc_valid),
      .desc_i              (desc),
      .desc_take_o         (desc_take),
      .host_abort_i        (host_abort),
      .job_o               (job),
      .job_active_o        (job_active),
      .job_abort_o         (job_abort),
      .rs_cmd_valid_o      (rs_cmd_valid),
      .rs_cmd_ready_i      (rs_cmd_ready),
      .rs_cmd_o            (rs_cmd),
      .rs_done_valid_i     (rs_done_valid),
      .rs_done_i           (rs_done),
      .cfo_cmd_valid_o     (cfo_cmd_valid),
      .cfo_cmd_ready_i     (cfo_cmd_ready),
      .cfo_cmd_o           (cfo_cmd),
      .cfo_done_valid_i    (cfo_done_valid),
      .cfo_done_i          (cfo_done),
      .omp_cmd_valid_o     (omp_cmd_valid),
      .omp_cmd_ready_i     (omp_cmd_ready),
      .omp_cmd_o           (omp_cmd),
      .omp_done_valid_i    (omp_done_valid),
      .omp_done_i          (omp_done),
      .comb_cmd_valid_o    (comb_cmd_valid),
      .comb_cmd_ready_i    (comb_cmd_ready),
      .comb_cmd_o          (comb_cmd),
      .comb_done_valid_i   (comb_done_valid),
      .comb_done_i         (comb_done),
      .refine_req_valid_o  (refine_req_valid),
      .refine_req_ready_i  (refine_req_ready),
      .refine_rsp_valid_i  (refine_rsp_valid),
      .refine_rsp_i        (refine_rsp),
      .refine_busy_i       (refine_busy),
      .refine_no_peak_o    (refine_no_peak),
      .cpl_valid_o         (cpl_valid),
      .cpl_ready_i         (cpl_ready),
      .cpl_o               (cpl),
      .cpl_done_i          (cpl_done),
      .desc_error_i        (desc_error),
      .irq_events_o        (seq_irq),
      .drop_o              (seq_drops)
  );

  // Ring and descriptor errors join the sequencer's causes.
  always_comb begin
    irq_events = seq_irq;
    irq_events[IrqRingError] = seq_irq[IrqRingError] | ring_error;
    irq_events[IrqDescError] = seq_irq[IrqDescError] | desc_failed;
  end

  // PACKET HALF
  eu_resampler #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_resampler (
      .clk_i        (clk_i),
      .rst_ni       (rst_core_n),
      .job_i        (job),
      .abort_i      (job_abort),
      .tbl_wr_i     (tbl_wr),
      .commit_ptr_i (commit_ptr),
      .cmd_valid_i  (rs_cmd_valid),
      .cmd_ready_o  (rs_cmd_ready),
      .cmd_i        (rs_cmd),
      .done_valid_o (rs_done_valid),
      .done_o       (rs_done),
      .span_valid_i (span_valid),
      .span_ready_o (span_ready),
      .span_i       (span),
      .point_valid_o(point_valid),
      .point_ready_i(point_ready),
      .point_o      (point),
      .span_done_o  (span_done),
      .span_error_o (span_error),
      .rd_req_o     (mem_req[MemRsRd]),
      .rd_rsp_i     (mem_rsp[MemRsRd]),
      .wr_req_o     (mem_req[MemRsWr]),
      .wr_rsp_i     (mem_rsp[MemRsWr])
  );

  // The pass borrows the resampler between a job's coarse estimate and its first block.
  eu_dop_refine #(
      .Cfg(Cfg)
  ) u_dop_refine (
      .clk_i        (clk_i),
      .rst_ni       (rst_core_n),
      .job_i        (job),
      .start_valid_i(refine_req_valid),
      .start_ready_o(refine_req_ready),
      .abort_i      (job_abort),
      .rsp_valid_o  (refine_rsp_valid),
      .rsp_o        (refine_rsp),
      .busy_o       (refine_busy),
      .span_valid_o (span_valid),
      .span_ready_i (span_ready),
      .span_o       (span),
      .point_valid_i(point_valid),
      .point_ready_o(point_ready),
      .point_i      (point),
      .span_done_i  (span_done),
      .span_error_i (span_error),
      .ref_req_o    (ref_req),
      .ref_rsp_i    (ref_rsp),
      .fft_req_o    (fft_req_refine),
      .fft_rsp_i    (fft_rsp_refine),
      .rd_req_o     (mem_req[MemDrRd]),
      .rd_rsp_i     (mem_rsp[MemDrRd]),
      .wr_req_o     (mem_req[MemDrWr]),
      .wr_rsp_i     (mem_rsp[MemDrWr])
  );

  // FFT PORT A SHARING
  eu_fft_share #(
      .fft_req_t(eu_fft_req_t),
      .fft_rsp_t(eu_fft_rsp_t)
  ) u_fft_share (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .refine_busy_i(refine_busy),
      .cfo_req_i    (fft_req_cfo),
      .cfo_rsp_o    (fft_rsp_cfo),
      .refine_req_i (fft_req_refine),
      .refine_rsp_o (fft_rsp_refine),
      .omp_req_i    (fft_req_omp),
      .fft_req_o    (fft_req_a),
      .fft_rsp_i    (fft_rsp_a)
  );

  eu_fft #(
      .Cfg      (Cfg),
      .fft_req_t(eu_fft_req_t),
      .fft_rsp_t(eu_fft_rsp_t)
  ) u_fft (
      .clk_i  (clk_i),
      .rst_ni (rst_core_n),
      .a_req_i(fft_req_a),
      .a_rsp_o(fft_rsp_a),
      .b_req_i(fft_req_omp),
      .b_rsp_o(fft_rsp_omp)
  );

  eu_cfo #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_cfo (
      .clk_i       (clk_i),
      .rst_ni      (rst_core_n),
      .job_i       (job),
      .abort_i     (job_abort),
      .cmd_valid_i (cfo_cmd_valid),
      .cmd_ready_o (cfo_cmd_ready),
      .cmd_i       (cfo_cmd),
      .done_valid_o(cfo_done_valid),
      .done_o      (cfo_done),
      .map_req_o   (map_req_cfo),
      .map_rsp_i   (map_rsp_cfo),
      .fft_req_o   (fft_req_cfo),
      .fft_rsp_i   (fft_rsp_cfo),
      .rd_req_o    (mem_req[MemCfoRd]),
      .rd_rsp_i    (mem_rsp[MemCfoRd]),
      .wr_req_o    (mem_req[MemCfoWr]),
      .wr_rsp_i    (mem_rsp[MemCfoWr])
  );

  eu_omp #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_omp (
      .clk_i       (clk_i),
      .rst_ni      (rst_core_n),
      .job_i       (job),
      .abort_i     (job_abort),
      .cmd_valid_i (omp_cmd_valid),
      .cmd_ready_o (omp_cmd_ready),
      .cmd_i       (omp_cmd),
      .done_valid_o(omp_done_valid),
      .done_o      (omp_done),
      .fft_req_o   (fft_req_omp),
      .fft_rsp_i   (fft_rsp_omp),
      .cir_o       (cir_entry),
      .cir_ready_i (cir_ready),
      .rd_req_o    (mem_req[MemOmpRd]),
      .rd_rsp_i    (mem_rsp[MemOmpRd]),
      .wr_req_o    (mem_req[MemOmpWr]),
      .wr_rsp_i    (mem_rsp[MemOmpWr])
  );

  eu_combiner #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_combiner (
      .clk_i        (clk_i),
      .rst_ni       (rst_core_n),
      .job_i        (job),
      .abort_i      (job_abort),
      .cmd_valid_i  (comb_cmd_valid),
      .cmd_ready_o  (comb_cmd_ready),
      .cmd_i        (comb_cmd),
      .done_valid_o (comb_done_valid),
      .done_o       (comb_done),
      .map_req_o    (map_req_comb),
      .map_rsp_i    (map_rsp_comb),
      .llr_o        (llr_beat),
      .llr_ready_i  (llr_ready),
      .stats_valid_o(stats_valid),
      .stats_o      (stats),
      .stats_ready_i(stats_ready),
      .snap_valid_o (snap_valid),
      .snap_data_o  (snap_data),
      .snap_ready_i (snap_ready),
      .rd_req_o     (mem_req[MemCombRd]),
      .rd_rsp_i     (mem_rsp[MemCombRd])
  );

  // MEMORY SIDE
  eu_dma #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_dma (
      .clk_i        (clk_i),
      .rst_ni       (rst_core_n),
      .cycle_i      (cycle_count),
      .desc_base_i  (desc_base),
      .desc_count_i (desc_count),
      .desc_tail_i  (desc_tail),
      .desc_head_o  (desc_head),
      .desc_clear_i (desc_clear),
      .desc_valid_o (desc_valid),
      .desc_o       (desc),
      .desc_take_i  (desc_take),
      .desc_error_o (desc_error),
      .desc_failed_o(desc_failed),
      .job_i        (job),
      .job_active_i (job_active),
      .llr_i        (llr_beat),
      .llr_ready_o  (llr_ready),
      .cir_i        (cir_entry),
      .cir_ready_o  (cir_ready),
      .stats_valid_i(stats_valid),
      .stats_i      (stats),
      .stats_ready_o(stats_ready),
      .snap_valid_i (snap_valid),
      .snap_data_i  (snap_data),
      .snap_ready_o (snap_ready),
      .cpl_valid_i  (cpl_valid),
      .cpl_ready_o  (cpl_ready),
      .cpl_i        (cpl),
      .cpl_done_o   (cpl_done),
      .rd_req_o     (mem_req[MemDmaRd]),
      .rd_rsp_i     (mem_rsp[MemDmaRd]),
      .wr_req_o     (mem_req[MemDmaWr]),
      .wr_rsp_i     (mem_rsp[MemDmaWr])
  );

  eu_axi_mgr #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi_mgr (
      .clk_i    (clk_i),
      .rst_ni   (rst_core_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i)
  );

  // PORT AND RING CHECKS
  eu_rx_checks #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_checks (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .apb_req_i      (apb_req_i),
      .apb_rsp_i      (apb_rsp_o),
      .axi_req_i      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i),
      .mode_i         (mode),
      .bb_valid_i     (bb_valid),
      .bb_frame_i     (bb_frame),
      .ring_req_i     (mem_req[MemRingWr]),
      .ring_rsp_i     (mem_rsp[MemRingWr]),
      .protect_valid_i(protect_valid),
      .protect_ptr_i  (protect_ptr)
  );

  // ASSERTIONS
  logic apb_write_done;

  assign apb_write_done = apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite
                          && apb_rsp_o.pready;

  // Units released on the same edge as the top, one edge after rst_core_n
  assert property (@(posedge clk_i)
    {u_regs.rst_n, u_capture.rst_n, u_ring_wr.rst_n, u_detector.rst_n, u_job_seq.rst_n,
     u_resampler.rst_n, u_dop_refine.rst_n, u_fft.rst_n, u_cfo.rst_n, u_omp.rst_n,
     u_combiner.rst_n, u_dma.rst_n, u_axi_mgr.rst_n} == {13{rst_n}})
  else $error("%m: a unit left reset on another edge");
  assert property (@(posedge clk_i) rst_core_n && $past(rst_core_n) |-> rst_n)
  else $error("%m: units held in reset past their release");

  // Interrupt follows its cause
  assert property (@(posedge clk_i) disable iff (!rst_n)
    |(irq_events & u_regs.irq_enable_q) && !apb_write_done |-> ##2 irq_o)
  else $error("%m: enabled interrupt event did not raise irq_o");
  assert property (@(posedge clk_i) disable iff (!rst_n) $fell(
      irq_o
  ) |-> $past(
      apb_write_done
  ) || $past(
      apb_write_done, 2
  ))
  else $error("%m: irq_o dropped without a host write");

endmodule
