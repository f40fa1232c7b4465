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
    margin = filter_margin(mode, FilterGuard) + FrameIdxWidth'(sweep_magnitude >> 14);
    if (mode.refine_enable) begin
      margin = margin + FrameIdxWidth'(refine_extra);
    end
    return margin;
  endfunction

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
  assign clamped_base = (protect_valid_i && open_base < protect_ptr_i) ? protect_ptr_i : open_base;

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

  assign claim_added_o = open_stage[2];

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

  // CLOSING
  typedef enum logic [1:0] {
    CloseIdle,
    CloseEstimate,
    ClosePush
  } close_state_e;

  close_state_e close_state;
  job_tag_t     next_tag;
  logic         estimate_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_state <= CloseIdle;
      close_sel   <= 1'b0;
      est_start_o <= 1'b0;
    end else begin
      est_start_o <= 1'b0;
      unique case (close_state)
        CloseIdle: begin
          if (|slot_closing && !est_claimed_i) begin
            close_sel   <= !slot_closing[0];
            close_state <= CloseEstimate;
            est_start_o <= slot_closing[0] ? !slot_timeout[0] : !slot_timeout[1];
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

  always_comb begin
    frame_idx_t post_frame;
    post_frame        = slot_t_post[close_sel][TimeWidth-1:TimeFracWidth];
    post_frame        = post_frame + FrameIdxWidth'(post_span(slot_mode[close_sel]));

    job_o             = '0;
    job_o.tag         = next_tag;
    job_o.t_pre       = slot_t_pre[close_sel];
    job_o.t_post      = slot_t_post[close_sel];
    job_o.chan_mask   = slot_mode[close_sel].hydro_mask & ~slot_flagged[close_sel];
    job_o.claim_start = slot_claim[close_sel];
    job_o.claim_end   = post_frame + filter_margin(slot_mode[close_sel], FilterGuard) + 1'b1;
    job_o.post_cycle  = slot_post_cycle[close_sel];
    job_o.mode        = slot_mode[close_sel];

    // status in order of precedence
    if (!estimate_used) begin
      job_o.status = StatusNoPostamble;
    end else if (slot_overrun[close_sel] || close_never_held) begin
      job_o.status = StatusOverrun;
    end else if (slot_gap[close_sel]) begin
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
  release_of_closing_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_release |-> slot_closing[close_sel]);
`endif

endmodule
