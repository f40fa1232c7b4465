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

  localparam int unsigned MinSpacing = 8;  // cycles between samples, sets the tracker spacing
  localparam int unsigned TokenDelay = 10;  // covers the trackers and the peak compare
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned FillWidth = HistLog2 + 1;

  // MODE
  // A mode applies only at a packet boundary and holds until the next one, so it is
  // registered once here to keep the port off the issue compares and the correlator.
  eu_mode_t mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= '0;
    end else begin
      mode_q <= mode_i;
    end
  end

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
      .rst_ni          (rst_ni),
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
  logic        [ 1:0] slot_open_q;
  frame_idx_t  [ 1:0] slot_peak_q;
  frame_idx_t  [ 1:0] slot_from_q;
  frame_idx_t  [ 1:0] slot_to_q;
  logic               older_q;
  logic        [ 1:0] slot_profile_ok_q;  // preamble profile kept for the same-path rule
  logic signed [25:0] window_low;
  logic signed [25:0] window_high;
  logic        [23:0] spread_q;  // 0.01 L_nom rounded up

  always_ff @(posedge clk_i) begin
    logic [37:0] scaled;
    scaled = 38'(mode_q.l_nom) * 38'd10486;
    spread_q    <= 24'(scaled >> 20) + 24'd1;
    window_low  <= 26'(mode_q.l_nom) - 26'(spread_q) - 26'(mode_q.post_margin);
    window_high <= 26'(mode_q.l_nom) + 26'(spread_q) + 26'(mode_q.post_margin);
  end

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

  // COMMAND ISSUE
  typedef enum logic [1:0] {
    IsIdle,
    IsSecond
  } issue_state_e;

  issue_state_e                            issue_q;
  logic         [         3:0]             spacing_q;
  logic                                    corr_ready;
  logic                                    corr_start;
  logic                                    corr_bank;
  logic         [LenWidth-1:0]             corr_len;
  logic         [HistLog2-1:0]             corr_newest;
  det_tag_t                                corr_tag;
  logic                                    need_pre;
  logic                                    need_post;
  logic         [         1:0]             eref_ok;
  logic         [         1:0][LenWidth:0] eref_sig_q;
  logic         [         1:0]             eref_dirty_q;
  logic         [         1:0][LenWidth:0] eref_sig;
  det_tag_t                                second_tag_q;
  logic         [HistLog2-1:0]             second_newest_q;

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

  assign eref_sig[0] = {mode_q.pre_bank, mode_q.pre_len};
  assign eref_sig[1] = {mode_q.post_bank, mode_q.post_len};
  assign eref_ok[0]  = (eref_sig_q[0] == eref_sig[0]) && !eref_dirty_q[0];
  assign eref_ok[1]  = (eref_sig_q[1] == eref_sig[1]) && !eref_dirty_q[1];

  always_comb begin
    corr_start = 1'b0;
    corr_bank = mode_q.pre_bank;
    corr_len = mode_q.pre_len;
    corr_newest = ready_addr_q;
    corr_tag = '{
        index: ready_index,
        post: 1'b0,
        energy: 1'b0,
        token: 1'b0,
        last: 1'b1,
        ex: ready_ex_pre_q
    };
    ready_take = 1'b0;
    if (issue_q == IsSecond) begin
      corr_start  = corr_ready && enable_i;
      corr_bank   = mode_q.post_bank;
      corr_len    = mode_q.post_len;
      corr_newest = second_newest_q;
      corr_tag    = second_tag_q;
    end else if (enable_i && ready_valid_q && corr_ready) begin
      if (need_pre && !eref_ok[0]) begin
        corr_start      = 1'b1;
        corr_tag.energy = 1'b1;
      end else if (need_post && !eref_ok[1]) begin
        corr_start      = 1'b1;
        corr_bank       = mode_q.post_bank;
        corr_len        = mode_q.post_len;
        corr_tag.post   = 1'b1;
        corr_tag.energy = 1'b1;
      end else if (spacing_q == '0) begin
        corr_start = 1'b1;
        ready_take = 1'b1;
        if (need_pre) begin
          corr_tag.last = !need_post;
        end else if (need_post) begin
          corr_bank     = mode_q.post_bank;
          corr_len      = mode_q.post_len;
          corr_tag.post = 1'b1;
          corr_tag.ex   = ready_ex_post_q;
        end else begin
          corr_len       = '0;
          corr_tag.token = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q      <= IsIdle;
      spacing_q    <= '0;
      eref_sig_q   <= '0;
      eref_dirty_q <= '1;
    end else begin
      if (spacing_q != '0) begin
        spacing_q <= spacing_q - 1'b1;
      end
      if (ready_take) begin
        spacing_q <= 4'(MinSpacing - 1);
      end
      if (!enable_i) begin
        issue_q <= IsIdle;
      end else if (issue_q == IsSecond) begin
        if (corr_ready) begin
          issue_q <= IsIdle;
        end
      end else if (ready_take && need_pre && need_post) begin
        issue_q <= IsSecond;
      end

      for (int which = 0; which < 2; which++) begin
        if (corr_start && corr_tag.energy && corr_tag.post == 1'(which)) begin
          eref_sig_q[which]   <= eref_sig[which];
          eref_dirty_q[which] <= 1'b0;
        end
        if (tbl_wr_i.valid && tbl_wr_i.bank == eref_sig[which][LenWidth]
            && tbl_wr_i.table_id == (which == 0 ? TblPreamble : TblPostamble)) begin
          eref_dirty_q[which] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ready_take) begin
      second_tag_q <= '{
          index: ready_index,
          post: 1'b1,
          energy: 1'b0,
          token: 1'b0,
          last: 1'b1,
          ex: ready_ex_post_q
      };
      second_newest_q <= ready_addr_q;
    end
  end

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
      .rst_ni        (rst_ni),
      .flush_i       (!enable_i),
      .hist_we_i     (ready_take),
      .hist_addr_i   (ready_addr_q),
      .hist_data_i   (ready_sample),
      .tbl_wr_i      (tbl_wr_i),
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
      .rst_ni (rst_ni),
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
  logic                           result_valid;
  frame_idx_t                     result_pos_pre;
  frame_idx_t                     result_pos_post;
  logic                           in_window;
  logic                           window_slot;
  logic         [            1:0] track_claim;
  logic         [            1:0] track_release;
  logic         [            1:0] track_release_ctl;
  logic         [            1:0] track_release_evt;
  logic         [            1:0] track_busy;
  logic         [            1:0] track_done;
  logic         [            1:0] track_claimed;
  det_peak_t                      peak_pre;
  det_peak_t                      peak_post;
  det_snap_t                      snap_pre;
  det_snap_t                      snap_post;
  frame_idx_t                     first_pre;
  frame_idx_t                     first_post;
  det_profile_t                   profile_pre;
  det_profile_t                   profile_post;
  det_profile_t                   norm_profile_post;
  logic         [ ProfileLen-1:0] profile_valid_pre;
  logic         [ ProfileLen-1:0] profile_valid_post;
  logic signed  [   ExpWidth-1:0] profile_top_pre;
  logic signed  [   ExpWidth-1:0] profile_top_post;
  logic         [CorrRamLog2-1:0] align_corr_addr;
  logic         [2*CorrWidth-1:0] align_corr_data;

  logic                           result_post;
  logic                           result_cross;
  cplx_corr_t                     result_corr;
  det_float_t                     result_power;
  det_float_t                     result_norm;

  // Positions are registered ahead of the trackers to keep the window compares
  // off the subtraction.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
      .rst_ni         (rst_ni),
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
      .busy_o         (track_busy[0]),
      .done_o         (track_done[0]),
      .claimed_o      (track_claimed[0]),
      .peak_o         (peak_pre),
      .snap_o         (snap_pre),
      .first_o        (first_pre),
      .profile_o      (profile_pre),
      .profile_valid_o(profile_valid_pre),
      .profile_top_o  (profile_top_pre),
      .norm_profile_o (),
      .corr_addr_i    ('0),
      .corr_data_o    ()
  );

  eu_det_track #(
      .Cfg     (Cfg),
      .KeepCorr(1'b1)
  ) u_track_post (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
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
      .busy_o         (track_busy[1]),
      .done_o         (track_done[1]),
      .claimed_o      (track_claimed[1]),
      .peak_o         (peak_post),
      .snap_o         (snap_post),
      .first_o        (first_post),
      .profile_o      (profile_post),
      .profile_valid_o(profile_valid_post),
      .profile_top_o  (profile_top_post),
      .norm_profile_o (norm_profile_post),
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

  // CONTROL
  // Each sample marker resolves the trackers and closes expired windows,
  // one step per cycle: postamble, preamble, slot 0, slot 1.
  logic [TokenDelay-1:0] token_q;
  frame_idx_t token_index_q[TokenDelay];
  logic [2:0] step_q;
  frame_idx_t step_pos_post;  // postamble position of the marked sample
  logic queue_push;
  det_decision_t queue_in;
  logic queue_full;
  logic queue_empty;
  logic queue_pop;
  det_decision_t queue_out;
  logic free_slot;
  logic last_closed_q;
  logic [1:0] expired;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= enable_i ? {token_q[TokenDelay-2:0], metric_valid && metric_tag.last} : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    token_index_q[0] <= metric_tag.index;
    for (int i = 1; i < TokenDelay; i++) begin
      token_index_q[i] <= token_index_q[i-1];
    end
  end

  // A new packet takes the free slot that was closed longer ago, so the job
  // sequencer has the most time to finish with a closed slot before it returns.
  assign free_slot = slot_open_q[0] ? 1'b1 : slot_open_q[1] ? 1'b0 : !last_closed_q;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      expired[i] = slot_open_q[i] && index_diff(step_pos_post, slot_to_q[i]) > 0 &&
          !((track_busy[1] || track_done[1]) && peak_post.slot == 1'(i));
    end
  end

  always_comb begin
    queue_push        = 1'b0;
    queue_in          = '{kind: DetPreamble, slot: 1'b0, src: SrcNone, pos: '0};
    track_claim       = '0;
    track_release_ctl = '0;
    if (!enable_i) begin
      for (int i = 1; i >= 0; i--) begin
        if (slot_open_q[i] && !queue_full) begin
          queue_push = 1'b1;
          queue_in   = '{kind: DetTimeout, slot: 1'(i), src: SrcNone, pos: slot_to_q[i]};
        end
      end
    end else begin
      unique case (step_q)
        3'd1: begin
          if (track_done[1] && !track_busy[0]) begin
            queue_push = 1'b1;
            queue_in = '{
                kind: DetPostamble,
                slot: peak_post.slot,
                src: slot_profile_ok_q[peak_post.slot] ? SrcAlign : SrcPost,
                pos: peak_post.pos
            };
            if (track_done[0] && same_peak) begin
              if (pre_larger_q) begin
                queue_in.src         = SrcPre;
                track_claim[0]       = 1'b1;
                track_release_ctl[1] = 1'b1;
              end else begin
                track_claim[1]       = 1'b1;
                track_release_ctl[0] = 1'b1;
              end
            end else begin
              track_claim[1] = 1'b1;
            end
          end
        end
        3'd2: begin
          if (track_done[0] && !track_busy[1] && !track_done[1]) begin
            queue_push     = 1'b1;
            track_claim[0] = 1'b1;
            if (slot_open_q == 2'b11) begin
              queue_in = '{kind: DetDrop, slot: 1'b0, src: SrcPre, pos: peak_pre.pos};
            end else begin
              queue_in = '{kind: DetPreamble, slot: free_slot, src: SrcPre, pos: peak_pre.pos};
            end
          end
        end
        3'd3: begin
          if (expired[0]) begin
            queue_push = 1'b1;
            queue_in   = '{kind: DetTimeout, slot: 1'b0, src: SrcNone, pos: slot_to_q[0]};
          end
        end
        3'd4: begin
          if (expired[1]) begin
            queue_push = 1'b1;
            queue_in   = '{kind: DetTimeout, slot: 1'b1, src: SrcNone, pos: slot_to_q[1]};
          end
        end
        default: ;
      endcase
    end

    // A full queue leaves the trackers and slots as they are until a later marker.
    if (queue_full) begin
      queue_push        = 1'b0;
      track_claim       = '0;
      track_release_ctl = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= '0;
      step_pos_post <= '0;
      slot_open_q   <= '0;
      slot_peak_q   <= '0;
      slot_from_q   <= '0;
      slot_to_q     <= '0;
      older_q       <= 1'b0;
      last_closed_q <= 1'b1;
    end else begin
      if (!enable_i) begin
        step_q <= '0;
      end else if (token_q[TokenDelay-1]) begin
        step_q        <= 3'd1;
        step_pos_post <= token_index_q[TokenDelay-1] - FrameIdxWidth'(mode_q.post_len) + 1'b1;
      end else if (step_q == 3'd4) begin
        step_q <= '0;
      end else if (step_q != '0) begin
        step_q <= step_q + 1'b1;
      end

      if (queue_push && !queue_full) begin
        unique case (queue_in.kind)
          DetPostamble, DetTimeout: begin
            slot_open_q[queue_in.slot] <= 1'b0;
            last_closed_q              <= queue_in.slot;
          end
          DetPreamble: begin
            slot_open_q[queue_in.slot] <= 1'b1;
            slot_peak_q[queue_in.slot] <= queue_in.pos;
            slot_from_q[queue_in.slot] <= queue_in.pos + FrameIdxWidth'(window_low);
            slot_to_q[queue_in.slot] <= queue_in.pos + FrameIdxWidth'(window_high);
            older_q <= slot_open_q[!queue_in.slot] ? !queue_in.slot : queue_in.slot;
          end
          default: ;
        endcase
      end
    end
  end

  eu_fifo #(
      .Width($bits(det_decision_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (queue_push && !queue_full),
      .data_i (queue_in),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_out),
      .empty_o(queue_empty),
      .count_o()
  );

  // PREAMBLE PROFILES
  // Each open packet keeps the hold window profile of its preamble, so the
  // postamble peak can be taken on the same path.
  det_profile_t [1:0]                 slot_profile_q;
  logic         [1:0][ProfileLen-1:0] slot_profile_valid_q;
  logic signed  [1:0][  ExpWidth-1:0] slot_profile_top_q;
  logic         [1:0][           5:0] slot_profile_offset_q;
  frame_idx_t                         pre_offset;
  logic                               align_start;
  logic                               align_busy;
  logic                               align_done;
  logic                               align_ready_q;
  det_peak_t                          align_peak;
  det_snap_t                          align_snap;

  assign pre_offset  = peak_pre.pos - first_pre;
  assign align_start = queue_push && !queue_full && queue_in.src == SrcAlign;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_profile_ok_q <= '0;
      align_ready_q     <= 1'b0;
    end else begin
      if (queue_push && !queue_full && queue_in.kind == DetPreamble) begin
        slot_profile_ok_q[queue_in.slot] <= pre_offset < FrameIdxWidth'(ProfileLen);
      end
      if (align_start) begin
        align_ready_q <= 1'b0;
      end else if (align_done) begin
        align_ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push && !queue_full && queue_in.kind == DetPreamble) begin
      slot_profile_q[queue_in.slot]        <= profile_pre;
      slot_profile_valid_q[queue_in.slot]  <= profile_valid_pre;
      slot_profile_top_q[queue_in.slot]    <= profile_top_pre;
      slot_profile_offset_q[queue_in.slot] <= pre_offset[5:0];
    end
  end

  eu_det_align #(
      .Cfg(Cfg)
  ) u_align (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (align_start),
      .pre_profile_i (slot_profile_q[queue_in.slot]),
      .pre_valid_i   (slot_profile_valid_q[queue_in.slot]),
      .pre_top_i     (slot_profile_top_q[queue_in.slot]),
      .pre_offset_i  (slot_profile_offset_q[queue_in.slot]),
      .post_first_i  (first_post),
      .post_profile_i(profile_post),
      .post_valid_i  (profile_valid_post),
      .post_top_i    (profile_top_post),
      .post_norm_i   (norm_profile_post),
      .post_peak_i   (peak_post),
      .post_snap_i   (snap_post),
      .corr_addr_o   (align_corr_addr),
      .corr_data_i   (align_corr_data),
      .busy_o        (align_busy),
      .done_o        (align_done),
      .peak_o        (align_peak),
      .snap_o        (align_snap)
  );

  // EVENTS
  typedef enum logic [1:0] {
    EvIdle,
    EvAlign,
    EvStart,
    EvFine
  } event_state_e;

  event_state_e        event_q;
  det_kind_e           current_kind_q;
  logic                current_slot_q;
  det_src_e            current_src_q;
  logic                fine_start;
  logic                fine_busy;
  logic                fine_done;
  logic signed  [10:0] fine_offset;
  logic         [15:0] fine_metric;
  frame_idx_t          fine_pos;
  det_float_t          fine_power;
  det_float_t          fine_norm;
  det_snap_t           fine_snap;
  time_t               fine_time;

  assign queue_pop  = (event_q == EvIdle) && !queue_empty && !evt_o.valid;
  assign fine_start = (event_q == EvStart);
  always_comb begin
    unique case (current_src_q)
      SrcPre: begin
        fine_pos   = peak_pre.pos;
        fine_power = peak_pre.power;
        fine_norm  = peak_pre.norm;
        fine_snap  = snap_pre;
      end
      SrcAlign: begin
        fine_pos   = align_peak.pos;
        fine_power = align_peak.power;
        fine_norm  = align_peak.norm;
        fine_snap  = align_snap;
      end
      default: begin
        fine_pos   = peak_post.pos;
        fine_power = peak_post.power;
        fine_norm  = peak_post.norm;
        fine_snap  = snap_post;
      end
    endcase
  end
  assign fine_time = {fine_pos, 8'h00} + TimeWidth'(fine_offset);

  eu_det_fine #(
      .Cfg(Cfg)
  ) u_fine (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (fine_start),
      .power_i (fine_power),
      .norm_i  (fine_norm),
      .snap_i  (fine_snap),
      .busy_o  (fine_busy),
      .done_o  (fine_done),
      .offset_o(fine_offset),
      .metric_o(fine_metric)
  );

  always_comb begin
    track_release_evt = '0;
    if (event_q == EvFine && fine_done) begin
      track_release_evt[0] = (current_src_q == SrcPre);
      track_release_evt[1] = (current_src_q == SrcPost || current_src_q == SrcAlign);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q        <= EvIdle;
      current_kind_q <= DetPreamble;
      current_slot_q <= 1'b0;
      current_src_q  <= SrcNone;
      evt_o          <= '0;
    end else begin
      evt_o.valid <= 1'b0;
      unique case (event_q)
        EvIdle: begin
          if (queue_pop) begin
            current_kind_q <= queue_out.kind;
            current_slot_q <= queue_out.slot;
            current_src_q  <= queue_out.src;
            if (queue_out.src == SrcNone) begin
              evt_o <= '{
                  valid: 1'b1,
                  kind: queue_out.kind,
                  pkt: queue_out.slot,
                  t: {queue_out.pos, 8'h00},
                  metric: '0
              };
            end else if (queue_out.src == SrcAlign) begin
              event_q <= EvAlign;
            end else begin
              event_q <= EvStart;
            end
          end
        end
        EvAlign: begin
          if (align_ready_q) begin
            event_q <= EvStart;
          end
        end
        EvStart: begin
          event_q <= EvFine;
        end
        EvFine: begin
          if (fine_done) begin
            event_q <= EvIdle;
            evt_o <= '{
                valid: 1'b1,
                kind: current_kind_q,
                pkt: current_slot_q,
                t: fine_time,
                metric: fine_metric
            };
          end
        end
        default: event_q <= EvIdle;
      endcase
    end
  end

  assign boundary_o = (slot_open_q == 2'b00) && queue_empty && (event_q == EvIdle)
                      && (!enable_i || (!track_busy[0] && !track_done[0]));

  // ASSERTIONS
`ifndef SYNTHESIS
  // At most one decision per tracker and two per slot can wait, five in all.
  queue_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !queue_full)
  else $error("detector decision queue full");
  event_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_o.valid |=> !evt_o.valid)
  else $error("detector event longer than one cycle");
  fine_on_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_q == EvFine |-> fine_busy && track_claimed[current_src_q != SrcPre])
  else $error("fine timing runs on a peak that is not claimed");
  align_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_start |-> !align_busy && !(event_q == EvAlign))
  else $error("profile alignment requested while one is running");
  claim_by_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(track_claim[0] && track_release[0]) && !(track_claim[1] && track_release[1]))
  else $error("tracker claimed and released together");
`endif

endmodule
