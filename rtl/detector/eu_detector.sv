// Preamble and postamble detector on the selected hydrophone sum.
module eu_detector
  import eu_pkg::*;
  import eu_det_pkg::*;
#(
    parameter eu_cfg_t     Cfg        = EuCfgDefault,
    parameter int unsigned InputDepth = 16,
    parameter type         ref_req_t  = eu_ref_rd_req_t,
    parameter type         ref_rsp_t  = eu_ref_rd_rsp_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         enable_i,
    input  eu_mode_t     mode_i,
    input  eu_tbl_wr_t   tbl_wr_i,
    input  logic         bb_valid_i,
    input  eu_bb_frame_t bb_frame_i,
    output eu_det_evt_t  evt_o,
    output logic         boundary_o,
    input  ref_req_t     ref_req_i,   // reference reads of the refinement pass
    output ref_rsp_t     ref_rsp_o
);

  localparam int unsigned FillWidth = HistLog2 + 1;

  // RESET RELEASE
  logic rst_n;

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // MODE
  // A mode applies only at a packet boundary and holds until the next one, so it is
  // registered once here to keep the port off the issue compares and the correlator.
  eu_mode_t mode_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= '0;
    end else begin
      mode_q <= mode_i;
    end
  end

  // TABLE WRITE REGISTER
  eu_tbl_wr_t tbl_wr;

  eu_tbl_wr_reg u_tbl_wr_reg (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .tbl_wr_i(tbl_wr_i),
      .tbl_wr_o(tbl_wr)
  );

  // FRONT END
  logic                       ready_valid_q;
  logic                       ready_take;
  frame_idx_t                 ready_index;
  cplx16_t                    ready_sample;
  logic       [ HistLog2-1:0] ready_addr_q;
  logic       [FillWidth-1:0] ready_fill_q;
  energy_t                    ready_ex_pre_q;
  energy_t                    ready_ex_post_q;
  frame_idx_t                 ready_pos_pre;
  frame_idx_t                 ready_pos_post;

  eu_det_front #(
      .Cfg       (Cfg),
      .InputDepth(InputDepth)
  ) u_front (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .enable_i        (enable_i),
      .mode_i          (mode_q),
      .bb_valid_i      (bb_valid_i),
      .bb_frame_i      (bb_frame_i),
      .ready_valid_o   (ready_valid_q),
      .ready_take_i    (ready_take),
      .ready_index_o   (ready_index),
      .ready_sample_o  (ready_sample),
      .ready_addr_o    (ready_addr_q),
      .ready_fill_o    (ready_fill_q),
      .ready_ex_pre_o  (ready_ex_pre_q),
      .ready_ex_post_o (ready_ex_post_q),
      .ready_pos_pre_o (ready_pos_pre),
      .ready_pos_post_o(ready_pos_post)
  );

  // PACKET SLOTS
  logic       [1:0] slot_open_q;
  frame_idx_t [1:0] slot_peak_q;
  frame_idx_t [1:0] slot_from_q;
  frame_idx_t [1:0] slot_to_q;
  logic             older_q;
  logic       [1:0] slot_profile_ok_q;  // preamble profile kept for the same-path rule

  function automatic logic blanked(input frame_idx_t pos, input logic [1:0] open,
                                   input frame_idx_t [1:0] peak, input frame_idx_t [1:0] from);
    logic result;
    result = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (open[i] && index_diff(pos, peak[i]) > 0 && index_diff(pos, from[i]) < 0) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  // DEMAND
  logic need_pre;
  logic need_post;

  always_comb begin
    need_pre = (ready_fill_q > FillWidth'(mode_q.pre_len)) &&
        !blanked(ready_pos_pre, slot_open_q, slot_peak_q, slot_from_q);
    need_post = 1'b0;
    if (ready_fill_q > FillWidth'(mode_q.post_len)) begin
      for (int i = 0; i < 2; i++) begin
        if (slot_open_q[i] && index_diff(
                ready_pos_post, slot_from_q[i]
            ) >= -48'sd8 && index_diff(
                ready_pos_post, slot_to_q[i]
            ) <= $signed(
                48'(mode_q.det_hold) + 48'd8
            )) begin
          need_post = 1'b1;
        end
      end
    end
  end

  // COMMAND ISSUE
  logic                    corr_ready;
  logic                    corr_start;
  logic                    corr_bank;
  logic     [LenWidth-1:0] corr_len;
  logic     [HistLog2-1:0] corr_newest;
  det_tag_t                corr_tag;

  eu_det_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .enable_i       (enable_i),
      .mode_i         (mode_q),
      .tbl_wr_i       (tbl_wr),
      .ready_valid_i  (ready_valid_q),
      .ready_take_o   (ready_take),
      .ready_index_i  (ready_index),
      .ready_addr_i   (ready_addr_q),
      .ready_ex_pre_i (ready_ex_pre_q),
      .ready_ex_post_i(ready_ex_post_q),
      .need_pre_i     (need_pre),
      .need_post_i    (need_post),
      .corr_ready_i   (corr_ready),
      .corr_start_o   (corr_start),
      .corr_bank_o    (corr_bank),
      .corr_len_o     (corr_len),
      .corr_newest_o  (corr_newest),
      .corr_tag_o     (corr_tag)
  );

  // CORRELATOR
  logic                            corr_valid;
  cplx_corr_t                      corr_result;
  det_tag_t                        corr_result_tag;
  logic       [1:0][ErefWidth-1:0] eref_q;

  eu_det_corr #(
      .Cfg      (Cfg),
      .ref_req_t(ref_req_t),
      .ref_rsp_t(ref_rsp_t)
  ) u_corr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .flush_i       (!enable_i),
      .hist_we_i     (ready_take),
      .hist_addr_i   (ready_addr_q),
      .hist_data_i   (ready_sample),
      .tbl_wr_i      (tbl_wr),
      .ref_req_i     (ref_req_i),
      .ref_rsp_o     (ref_rsp_o),
      .start_i       (corr_start),
      .ready_o       (corr_ready),
      .start_bank_i  (corr_bank),
      .start_len_i   (corr_len),
      .start_newest_i(corr_newest),
      .start_tag_i   (corr_tag),
      .res_valid_o   (corr_valid),
      .res_o         (corr_result),
      .res_tag_o     (corr_result_tag)
  );

  always_ff @(posedge clk_i) begin
    if (corr_valid && corr_result_tag.energy) begin
      eref_q[corr_result_tag.post] <= ErefWidth'(corr_result.re);
    end
  end

  // METRIC
  logic       metric_valid;
  cplx_corr_t metric_corr;
  det_tag_t   metric_tag;
  logic       metric_cross;
  det_float_t metric_power;
  det_float_t metric_norm;

  eu_det_metric #(
      .Cfg(Cfg)
  ) u_metric (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .flush_i(!enable_i),
      .theta_i(mode_q.det_theta),
      .eref_i (eref_q),
      .valid_i(corr_valid && !corr_result_tag.energy),
      .corr_i (corr_result),
      .tag_i  (corr_result_tag),
      .valid_o(metric_valid),
      .corr_o (metric_corr),
      .tag_o  (metric_tag),
      .cross_o(metric_cross),
      .power_o(metric_power),
      .norm_o (metric_norm)
  );

  // HOLD TRACKERS
  logic                          result_valid;
  frame_idx_t                    result_pos_pre;
  frame_idx_t                    result_pos_post;
  logic                          in_window;
  logic                          window_slot;
  logic        [            1:0] track_claim;
  logic        [            1:0] track_release;
  logic        [            1:0] track_release_ctl;
  logic        [            1:0] track_release_evt;
  logic                          track_start;
  logic        [            1:0] track_busy;
  logic        [            1:0] track_done;
  logic        [            1:0] track_claimed;
  det_peak_t                     peak_pre;
  det_peak_t                     peak_post;
  det_snap_t                     snap_pre;
  det_snap_t                     snap_post;
  frame_idx_t                    first_pre;
  frame_idx_t                    first_post;
  logic                          profile_we_pre;
  logic        [ProfileLog2-1:0] profile_waddr_pre;
  det_float_t                    profile_wdata_pre;
  logic                          post_re;
  logic        [ProfileLog2-1:0] post_raddr;
  det_float_t                    post_power;
  det_float_t                    post_norm;
  logic        [ ProfileLen-1:0] profile_valid_pre;
  logic        [ ProfileLen-1:0] profile_valid_post;
  logic signed [   ExpWidth-1:0] profile_top_pre;
  logic signed [   ExpWidth-1:0] profile_top_post;
  logic        [CorrRamLog2-1:0] align_corr_addr;
  logic        [2*CorrWidth-1:0] align_corr_data;

  logic                          result_post;
  logic                          result_cross;
  cplx_corr_t                    result_corr;
  det_float_t                    result_power;
  det_float_t                    result_norm;

  // Positions are registered ahead of the trackers to keep the window compares
  // off the subtraction.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= metric_valid && !metric_tag.token && !metric_tag.energy && enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    result_post     <= metric_tag.post;
    result_pos_pre  <= metric_tag.index - FrameIdxWidth'(mode_q.pre_len) + 1'b1;
    result_pos_post <= metric_tag.index - FrameIdxWidth'(mode_q.post_len) + 1'b1;
    result_cross    <= metric_cross;
    result_corr     <= metric_corr;
    result_power    <= metric_power;
    result_norm     <= metric_norm;
  end
  assign track_release = track_release_ctl | track_release_evt;

  // A postamble crossing belongs to the oldest packet whose window holds it.
  always_comb begin
    logic [1:0] hit;
    for (int i = 0; i < 2; i++) begin
      hit[i] = slot_open_q[i] && index_diff(result_pos_post, slot_from_q[i]) >= 0 &&
          index_diff(result_pos_post, slot_to_q[i]) <= 0;
    end
    in_window   = |hit;
    window_slot = (hit == 2'b11) ? older_q : hit[1];
  end

  eu_det_track #(
      .Cfg(Cfg)
  ) u_track_pre (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clear_i        (!enable_i),
      .hold_i         (mode_q.det_hold),
      .valid_i        (result_valid && !result_post),
      .accept_i       (!blanked(result_pos_pre, slot_open_q, slot_peak_q, slot_from_q)),
      .cross_i        (result_cross),
      .slot_i         (1'b0),
      .pos_i          (result_pos_pre),
      .corr_i         (result_corr),
      .power_i        (result_power),
      .norm_i         (result_norm),
      .claim_i        (track_claim[0]),
      .release_i      (track_release[0]),
      .start_o        (track_start),
      .busy_o         (track_busy[0]),
      .done_o         (track_done[0]),
      .claimed_o      (track_claimed[0]),
      .peak_o         (peak_pre),
      .snap_o         (snap_pre),
      .first_o        (first_pre),
      .profile_we_o   (profile_we_pre),
      .profile_waddr_o(profile_waddr_pre),
      .profile_wdata_o(profile_wdata_pre),
      .profile_valid_o(profile_valid_pre),
      .profile_top_o  (profile_top_pre),
      .profile_re_i   (1'b0),
      .profile_raddr_i('0),
      .profile_power_o(),
      .profile_norm_o (),
      .corr_addr_i    ('0),
      .corr_data_o    ()
  );

  eu_det_track #(
      .Cfg     (Cfg),
      .KeepCorr(1'b1)
  ) u_track_post (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clear_i        (!enable_i),
      .hold_i         (mode_q.det_hold),
      .valid_i        (result_valid && result_post),
      .accept_i       (1'b1),
      .cross_i        (result_cross && in_window),
      .slot_i         (window_slot),
      .pos_i          (result_pos_post),
      .corr_i         (result_corr),
      .power_i        (result_power),
      .norm_i         (result_norm),
      .claim_i        (track_claim[1]),
      .release_i      (track_release[1]),
      .start_o        (),
      .busy_o         (track_busy[1]),
      .done_o         (track_done[1]),
      .claimed_o      (track_claimed[1]),
      .peak_o         (peak_post),
      .snap_o         (snap_post),
      .first_o        (first_post),
      .profile_we_o   (),
      .profile_waddr_o(),
      .profile_wdata_o(),
      .profile_valid_o(profile_valid_post),
      .profile_top_o  (profile_top_post),
      .profile_re_i   (post_re),
      .profile_raddr_i(post_raddr),
      .profile_power_o(post_power),
      .profile_norm_o (post_norm),
      .corr_addr_i    (align_corr_addr),
      .corr_data_o    (align_corr_data)
  );

  // EQUAL REFERENCE COMPARE
  logic        [        31:0] pre_cross_q;
  logic        [        31:0] post_cross_q;
  logic signed [ExpWidth-1:0] pre_exp_q;
  logic signed [ExpWidth-1:0] post_exp_q;
  logic                       pre_larger_q;
  logic                       same_peak;
  frame_idx_t                 peak_gap;

  always_ff @(posedge clk_i) begin
    pre_cross_q <= peak_pre.power.man * peak_post.norm.man;
    post_cross_q <= peak_post.power.man * peak_pre.norm.man;
    pre_exp_q <= peak_pre.power.exp + peak_post.norm.exp;
    post_exp_q <= peak_post.power.exp + peak_pre.norm.exp;
    pre_larger_q <= float_gt(
        product_float(pre_cross_q, pre_exp_q, 1'b0), product_float(post_cross_q, post_exp_q, 1'b0)
    );
  end

  assign peak_gap  = peak_pre.pos - peak_post.pos;
  assign same_peak = (index_diff(peak_gap, '0) <= 48'sd2) && (index_diff(peak_gap, '0) >= -48'sd2);

  // DECISIONS
  logic          queue_push;
  det_decision_t queue_in;
  logic          queue_empty;
  logic          queue_pop;
  det_decision_t queue_out;

  eu_det_decide #(
      .Cfg(Cfg)
  ) u_decide (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .enable_i        (enable_i),
      .mode_i          (mode_q),
      .marker_i        (metric_valid && metric_tag.last),
      .marker_index_i  (metric_tag.index),
      .track_busy_i    (track_busy),
      .track_done_i    (track_done),
      .peak_pre_pos_i  (peak_pre.pos),
      .peak_post_pos_i (peak_post.pos),
      .peak_post_slot_i(peak_post.slot),
      .same_peak_i     (same_peak),
      .pre_larger_i    (pre_larger_q),
      .profile_ok_i    (slot_profile_ok_q),
      .track_claim_o   (track_claim),
      .track_release_o (track_release_ctl),
      .slot_open_o     (slot_open_q),
      .slot_peak_o     (slot_peak_q),
      .slot_from_o     (slot_from_q),
      .slot_to_o       (slot_to_q),
      .older_o         (older_q),
      .decide_o        (queue_push),
      .decision_o      (queue_in),
      .queue_pop_i     (queue_pop),
      .queue_empty_o   (queue_empty),
      .queue_data_o    (queue_out)
  );

  // PREAMBLE PROFILES
  // Each open packet keeps the hold window profile of its preamble, so the
  // postamble peak can be taken on the same path. The profiles sit in four
  // buffers of one store, held by the preamble tracker, the two slots and the
  // alignment. A preamble decision swaps the tracker's buffer with its slot's and
  // an alignment start swaps the slot's with the alignment's, so no profile is copied.
  localparam int unsigned Buffers = 4;
  localparam int unsigned BufferLog2 = $clog2(Buffers);

  typedef logic [BufferLog2-1:0] buffer_t;

  buffer_t                                       live_buffer_q;
  buffer_t     [            1:0]                 slot_buffer_q;
  buffer_t                                       align_buffer_q;
  logic        [            1:0][ProfileLen-1:0] slot_profile_valid_q;
  logic signed [            1:0][  ExpWidth-1:0] slot_profile_top_q;
  logic        [            1:0][           5:0] slot_profile_offset_q;
  frame_idx_t                                    pre_offset;
  logic                                          align_start;
  logic                                          align_busy;
  logic                                          align_done;
  det_peak_t                                     align_peak;
  det_snap_t                                     align_snap;
  logic                                          pre_re;
  logic        [ProfileLog2-1:0]                 pre_raddr;
  det_float_t                                    pre_rdata;

  assign pre_offset  = peak_pre.pos - first_pre;
  assign align_start = queue_push && queue_in.src == SrcAlign;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slot_profile_ok_q <= '0;
      live_buffer_q     <= buffer_t'(0);
      slot_buffer_q     <= {buffer_t'(2), buffer_t'(1)};
      align_buffer_q    <= buffer_t'(3);
    end else begin
      if (queue_push && queue_in.kind == DetPreamble) begin
        slot_profile_ok_q[queue_in.slot] <= pre_offset < FrameIdxWidth'(ProfileLen);
        slot_buffer_q[queue_in.slot]     <= live_buffer_q;
        live_buffer_q                    <= slot_buffer_q[queue_in.slot];
      end
      if (align_start) begin
        slot_buffer_q[queue_in.slot] <= align_buffer_q;
        align_buffer_q               <= slot_buffer_q[queue_in.slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push && queue_in.kind == DetPreamble) begin
      slot_profile_valid_q[queue_in.slot]  <= profile_valid_pre;
      slot_profile_top_q[queue_in.slot]    <= profile_top_pre;
      slot_profile_offset_q[queue_in.slot] <= pre_offset[5:0];
    end
  end

  // The tracker's write takes the port and holds the alignment's scan for that cycle.
  eu_ram_sp #(
      .Depth(Buffers * ProfileLen),
      .Width($bits(det_float_t))
  ) u_pre_profiles (
      .clk_i  (clk_i),
      .ce_i   (profile_we_pre || pre_re),
      .we_i   (profile_we_pre),
      .addr_i (profile_we_pre ? {live_buffer_q, profile_waddr_pre} : {align_buffer_q, pre_raddr}),
      .wdata_i(profile_wdata_pre),
      .rdata_o(pre_rdata)
  );

  eu_det_align #(
      .Cfg(Cfg)
  ) u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (align_start),
      .pre_valid_i (slot_profile_valid_q[queue_in.slot]),
      .pre_top_i   (slot_profile_top_q[queue_in.slot]),
      .pre_offset_i(slot_profile_offset_q[queue_in.slot]),
      .pre_re_o    (pre_re),
      .pre_raddr_o (pre_raddr),
      .pre_rdata_i (pre_rdata),
      .pre_wait_i  (profile_we_pre),
      .post_first_i(first_post),
      .post_valid_i(profile_valid_post),
      .post_top_i  (profile_top_post),
      .post_re_o   (post_re),
      .post_raddr_o(post_raddr),
      .post_power_i(post_power),
      .post_norm_i (post_norm),
      .post_peak_i (peak_post),
      .post_snap_i (snap_post),
      .corr_addr_o (align_corr_addr),
      .corr_data_i (align_corr_data),
      .busy_o      (align_busy),
      .done_o      (align_done),
      .peak_o      (align_peak),
      .snap_o      (align_snap)
  );

  // EVENTS
  logic event_idle;

  eu_det_event #(
      .Cfg(Cfg)
  ) u_event (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .queue_empty_i  (queue_empty),
      .queue_data_i   (queue_out),
      .queue_pop_o    (queue_pop),
      .align_start_i  (align_start),
      .align_done_i   (align_done),
      .align_busy_i   (align_busy),
      .align_peak_i   (align_peak),
      .align_snap_i   (align_snap),
      .peak_pre_i     (peak_pre),
      .snap_pre_i     (snap_pre),
      .peak_post_i    (peak_post),
      .snap_post_i    (snap_post),
      .track_claimed_i(track_claimed),
      .track_release_o(track_release_evt),
      .idle_o         (event_idle),
      .evt_o          (evt_o)
  );

  // BOUNDARY FLAG
  // The flag is registered, so it is set only where the boundary holds now and none of its terms
  // can fail on the next edge. A decision being queued or a preamble hold window about to open
  // clears it a cycle early, and a packet can never open in a cycle where it is high.
  logic boundary_now;
  logic boundary_q;

  assign boundary_now = (slot_open_q == 2'b00) && queue_empty && event_idle
                        && (!enable_i || (!track_busy[0] && !track_done[0]));

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      boundary_q <= 1'b0;
    end else begin
      boundary_q <= boundary_now && !queue_push && (!enable_i || !track_start);
    end
  end

  assign boundary_o = boundary_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The preamble tracker never writes while its buffer changes hands.
  pre_profile_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      queue_push && queue_in.kind == DetPreamble |-> !profile_we_pre)
  else $error("preamble profile written while its buffer is handed to a slot");
  align_buffer_held :
  assert property (@(posedge clk_i) disable iff (!rst_n) align_start |-> !align_busy)
  else $error("alignment buffer handed over while an alignment runs");
  boundary_conservative :
  assert property (@(posedge clk_i) disable iff (!rst_n) boundary_q |-> boundary_now)
  else $error("boundary flag set while a packet is open or about to open");
  claim_by_one :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !(track_claim[0] && track_release[0]) && !(track_claim[1] && track_release[1]))
  else $error("tracker claimed and released together");
`endif

endmodule
