// Detector events from the decision queue, with fine timing of every peak.
module eu_det_event
  import eu_pkg::*;
  import eu_det_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                queue_empty_i,
    input  det_decision_t       queue_data_i,
    output logic                queue_pop_o,
    input  logic                align_start_i,
    input  logic                align_done_i,
    input  logic                align_busy_i,
    input  det_peak_t           align_peak_i,
    input  det_snap_t           align_snap_i,
    input  det_peak_t           peak_pre_i,
    input  det_snap_t           snap_pre_i,
    input  det_peak_t           peak_post_i,
    input  det_snap_t           snap_post_i,
    input  logic          [1:0] track_claimed_i,
    output logic          [1:0] track_release_o,
    output logic                idle_o,
    output eu_det_evt_t         evt_o
);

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
  logic                align_ready_q;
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

  // PROFILE ALIGNMENT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_ready_q <= 1'b0;
    end else if (align_start_i) begin
      align_ready_q <= 1'b0;
    end else if (align_done_i) begin
      align_ready_q <= 1'b1;
    end
  end

  // FINE TIMING
  assign queue_pop_o = (event_q == EvIdle) && !queue_empty_i && !evt_o.valid;
  assign fine_start  = (event_q == EvStart);
  always_comb begin
    unique case (current_src_q)
      SrcPre: begin
        fine_pos   = peak_pre_i.pos;
        fine_power = peak_pre_i.power;
        fine_norm  = peak_pre_i.norm;
        fine_snap  = snap_pre_i;
      end
      SrcAlign: begin
        fine_pos   = align_peak_i.pos;
        fine_power = align_peak_i.power;
        fine_norm  = align_peak_i.norm;
        fine_snap  = align_snap_i;
      end
      default: begin
        fine_pos   = peak_post_i.pos;
        fine_power = peak_post_i.power;
        fine_norm  = peak_post_i.norm;
        fine_snap  = snap_post_i;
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
    track_release_o = '0;
    if (event_q == EvFine && fine_done) begin
      track_release_o[0] = (current_src_q == SrcPre);
      track_release_o[1] = (current_src_q == SrcPost || current_src_q == SrcAlign);
    end
  end

  // EVENT STATE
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
          if (queue_pop_o) begin
            current_kind_q <= queue_data_i.kind;
            current_slot_q <= queue_data_i.slot;
            current_src_q  <= queue_data_i.src;
            if (queue_data_i.src == SrcNone) begin
              evt_o <= '{
                  valid: 1'b1,
                  kind: queue_data_i.kind,
                  pkt: queue_data_i.slot,
                  t: {queue_data_i.pos, 8'h00},
                  metric: '0
              };
            end else if (queue_data_i.src == SrcAlign) begin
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

  assign idle_o = (event_q == EvIdle);

  // ASSERTIONS
`ifndef SYNTHESIS
  event_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_o.valid |=> !evt_o.valid)
  else $error("detector event longer than one cycle");
  fine_on_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_q == EvFine |-> fine_busy && track_claimed_i[current_src_q != SrcPre])
  else $error("fine timing runs on a peak that is not claimed");
  align_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_start_i |-> !align_busy_i && !(event_q == EvAlign))
  else $error("profile alignment requested while one is running");
`endif

endmodule
