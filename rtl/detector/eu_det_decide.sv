// Packet slots and the decision queue of the detector.
module eu_det_decide
  import eu_pkg::*;
  import eu_det_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                enable_i,
    input  eu_mode_t            mode_i,
    input  logic                marker_i,          // last pass of a sample leaves the metric
    input  frame_idx_t          marker_index_i,
    input  logic          [1:0] track_busy_i,
    input  logic          [1:0] track_done_i,
    input  frame_idx_t          peak_pre_pos_i,
    input  frame_idx_t          peak_post_pos_i,
    input  logic                peak_post_slot_i,
    input  logic                same_peak_i,
    input  logic                pre_larger_i,
    input  logic          [1:0] profile_ok_i,      // preamble profile kept for the same-path rule
    output logic          [1:0] track_claim_o,
    output logic          [1:0] track_release_o,
    output logic          [1:0] slot_open_o,
    output frame_idx_t    [1:0] slot_peak_o,
    output frame_idx_t    [1:0] slot_from_o,
    output frame_idx_t    [1:0] slot_to_o,
    output logic                older_o,
    output logic                decide_o,          // decision taken into the queue
    output det_decision_t       decision_o,
    input  logic                queue_pop_i,
    output logic                queue_empty_o,
    output det_decision_t       queue_data_o
);

  localparam int unsigned TokenDelay = 10;  // covers the trackers and the peak compare
  localparam int unsigned QueueDepth = 8;

  // PACKET SLOTS
  logic        [ 1:0] slot_open_q;
  frame_idx_t  [ 1:0] slot_peak_q;
  frame_idx_t  [ 1:0] slot_from_q;
  frame_idx_t  [ 1:0] slot_to_q;
  logic               older_q;
  logic signed [25:0] window_low;
  logic signed [25:0] window_high;
  logic        [23:0] spread_q;  // 0.01 L_nom rounded up

  always_ff @(posedge clk_i) begin
    logic [37:0] scaled;
    scaled = 38'(mode_i.l_nom) * 38'd10486;
    spread_q    <= 24'(scaled >> 20) + 24'd1;
    window_low  <= 26'(mode_i.l_nom) - 26'(spread_q) - 26'(mode_i.post_margin);
    window_high <= 26'(mode_i.l_nom) + 26'(spread_q) + 26'(mode_i.post_margin);
  end

  // DECISIONS
  // Each sample marker resolves the trackers and closes expired windows,
  // one step per cycle: postamble, preamble, slot 0, slot 1.
  logic [TokenDelay-1:0] token_q;
  frame_idx_t token_index_q[TokenDelay];
  logic [2:0] step_q;
  frame_idx_t step_pos_post;  // postamble position of the marked sample
  logic queue_push;
  det_decision_t queue_in;
  logic queue_full;
  logic free_slot;
  logic last_closed_q;
  logic [1:0] expired;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= enable_i ? {token_q[TokenDelay-2:0], marker_i} : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    token_index_q[0] <= marker_index_i;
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
          !((track_busy_i[1] || track_done_i[1]) && peak_post_slot_i == 1'(i));
    end
  end

  always_comb begin
    queue_push      = 1'b0;
    queue_in        = '{kind: DetPreamble, slot: 1'b0, src: SrcNone, pos: '0};
    track_claim_o   = '0;
    track_release_o = '0;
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
          if (track_done_i[1] && !track_busy_i[0]) begin
            queue_push = 1'b1;
            queue_in = '{
                kind: DetPostamble,
                slot: peak_post_slot_i,
                src: profile_ok_i[peak_post_slot_i] ? SrcAlign : SrcPost,
                pos: peak_post_pos_i
            };
            if (track_done_i[0] && same_peak_i) begin
              if (pre_larger_i) begin
                queue_in.src       = SrcPre;
                track_claim_o[0]   = 1'b1;
                track_release_o[1] = 1'b1;
              end else begin
                track_claim_o[1]   = 1'b1;
                track_release_o[0] = 1'b1;
              end
            end else begin
              track_claim_o[1] = 1'b1;
            end
          end
        end
        3'd2: begin
          if (track_done_i[0] && !track_busy_i[1] && !track_done_i[1]) begin
            queue_push       = 1'b1;
            track_claim_o[0] = 1'b1;
            if (slot_open_q == 2'b11) begin
              queue_in = '{kind: DetDrop, slot: 1'b0, src: SrcPre, pos: peak_pre_pos_i};
            end else begin
              queue_in = '{
                  kind: DetPreamble,
                  slot: free_slot,
                  src: SrcPre,
                  pos: peak_pre_pos_i
              };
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
      queue_push      = 1'b0;
      track_claim_o   = '0;
      track_release_o = '0;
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
        step_pos_post <= token_index_q[TokenDelay-1] - FrameIdxWidth'(mode_i.post_len) + 1'b1;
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
      .pop_i  (queue_pop_i),
      .data_o (queue_data_o),
      .empty_o(queue_empty_o),
      .count_o()
  );

  // OUTPUTS
  assign slot_open_o = slot_open_q;
  assign slot_peak_o = slot_peak_q;
  assign slot_from_o = slot_from_q;
  assign slot_to_o   = slot_to_q;
  assign older_o     = older_q;
  assign decide_o    = queue_push && !queue_full;
  assign decision_o  = queue_in;

  // ASSERTIONS
`ifndef SYNTHESIS
  // At most one decision per tracker and two per slot can wait, five in all.
  queue_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !queue_full)
  else $error("detector decision queue full");
`endif

endmodule
