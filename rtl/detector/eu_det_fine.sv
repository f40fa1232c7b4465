// Fine timing on a 1/16-sample grid with a parabola through the fine maximum.
module eu_det_fine
  import eu_pkg::*;
  import eu_det_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  det_float_t         power_i,   // held until done_o
    input  det_float_t         norm_i,
    input  det_snap_t          snap_i,
    output logic               busy_o,
    output logic               done_o,
    output logic signed [10:0] offset_o,  // 1/256 sample from the integer peak
    output logic        [15:0] metric_o   // unsigned 0.16
);

  localparam int unsigned OpWidth = 18;
  localparam int unsigned FineWidth = 19;
  localparam int unsigned PowerWidth = 2 * FineWidth + 1;
  localparam int signed GridHalf = 16;

  typedef enum logic [2:0] {
    FnIdle,
    FnScale,
    FnRun,
    FnDrain,
    FnDivide,
    FnDone
  } fine_state_e;

  fine_state_e       state_q;
  logic        [5:0] shift_q;
  logic signed [5:0] point_q;  // fine offset in 1/16 sample, -16 to 16
  logic        [2:0] tap_q;
  logic              issue;
  logic              point_last;

  assign issue      = (state_q == FnRun);
  assign point_last = (point_q == 6'(GridHalf)) && (tap_q == 3'd7);

  corr_t snap_re[SnapLen];
  corr_t snap_im[SnapLen];

  always_comb begin
    for (int i = 0; i < SnapLen; i++) begin
      snap_re[i] = snap_i[i][2*CorrWidth-1:CorrWidth];
      snap_im[i] = snap_i[i][CorrWidth-1:0];
    end
  end

  // SNAPSHOT SCALE
  // Shift every sample by the same amount so the largest part fits 18 bits.
  logic [5:0] scale_shift;

  always_comb begin
    logic [CorrWidth-1:0] spread;
    int                   bits;
    spread = '0;
    for (int i = 0; i < SnapLen; i++) begin
      spread |= snap_re[i] ^ {CorrWidth{snap_re[i][CorrWidth-1]}};
      spread |= snap_im[i] ^ {CorrWidth{snap_im[i][CorrWidth-1]}};
    end
    bits = 0;
    for (int i = 0; i < CorrWidth; i++) begin
      if (spread[i]) begin
        bits = i + 1;
      end
    end
    scale_shift = (bits + 1 > OpWidth) ? 6'(bits + 1 - OpWidth) : '0;
  end

  // GRID AND VERTEX
  logic                      div_start;
  logic                      grid_done;
  logic        [        3:0] lag;
  logic signed [OpWidth-1:0] op_re;
  logic signed [OpWidth-1:0] op_im;
  logic                      edge_point;
  logic                      vertex_busy;
  logic                      vertex_done;
  logic signed [       10:0] grid_offset;

  // Taps outside the snapshot read zero, which the grid applies itself.
  assign op_re = OpWidth'(snap_re[lag] >>> shift_q);
  assign op_im = OpWidth'(snap_im[lag] >>> shift_q);

  eu_fine_grid #(
      .Channels  (1),
      .PowerWidth(PowerWidth)
  ) u_grid (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (state_q == FnScale),
      .flush_i       (1'b0),
      .issue_i       (issue),
      .point_i       (point_q),
      .channel_i     (1'b0),
      .tap_i         (tap_q),
      .lag_o         (lag),
      .lag_valid_o   (),
      .op_re_i       (op_re),
      .op_im_i       (op_im),
      .power_valid_o (),
      .power_o       (),
      .grid_done_o   (grid_done),
      .vertex_start_i(div_start),
      .edge_o        (edge_point),
      .vertex_busy_o (vertex_busy),
      .vertex_done_o (vertex_done),
      .offset_o      (grid_offset)
  );

  // METRIC DIVIDER
  logic        metric_done;
  logic        metric_busy;
  logic [16:0] metric_quo;
  logic        vertex_ready_q;
  logic        metric_ready_q;
  logic [16:0] metric_quo_q;

  assign div_start = (state_q == FnDrain) && grid_done;

  eu_div #(
      .NumWidth(32),
      .DenWidth(16),
      .QuoWidth(17)
  ) u_metric_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .num_i     ({power_i.man, 16'h0000}),
      .den_i     (norm_i.man),
      .busy_o    (metric_busy),
      .done_o    (metric_done),
      .quo_o     (metric_quo),
      .rem_o     (),
      .div_zero_o()
  );

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= FnIdle;
      point_q        <= '0;
      tap_q          <= '0;
      shift_q        <= '0;
      vertex_ready_q <= 1'b0;
      metric_ready_q <= 1'b0;
      metric_quo_q   <= '0;
    end else begin
      unique case (state_q)
        FnIdle: begin
          if (start_i) begin
            state_q <= FnScale;
          end
        end
        FnScale: begin
          shift_q <= scale_shift;
          point_q <= -6'(GridHalf);
          tap_q   <= '0;
          state_q <= FnRun;
        end
        FnRun: begin
          tap_q <= tap_q + 1'b1;
          if (tap_q == 3'd7) begin
            point_q <= point_q + 1'b1;
          end
          if (point_last) begin
            state_q <= FnDrain;
          end
        end
        FnDrain: begin
          if (div_start) begin
            state_q        <= FnDivide;
            vertex_ready_q <= edge_point;
            metric_ready_q <= 1'b0;
          end
        end
        FnDivide: begin
          if (vertex_done) begin
            vertex_ready_q <= 1'b1;
          end
          if (metric_done) begin
            metric_ready_q <= 1'b1;
            metric_quo_q   <= metric_quo;
          end
          if (vertex_ready_q && metric_ready_q) begin
            state_q <= FnDone;
          end
        end
        FnDone: begin
          state_q <= FnIdle;
        end
        default: state_q <= FnIdle;
      endcase
    end
  end

  // RESULTS
  logic signed [ExpWidth-1:0] metric_exp;

  assign metric_exp = power_i.exp - norm_i.exp;

  always_comb begin
    logic [47:0] scaled;
    scaled = '0;
    if (power_i.zero) begin
      metric_o = '0;
    end else if (norm_i.zero || metric_exp > 10'sd15) begin
      metric_o = 16'hffff;
    end else if (metric_exp >= 0) begin
      scaled   = 48'(metric_quo_q) << metric_exp;
      metric_o = (scaled > 48'hffff) ? 16'hffff : scaled[15:0];
    end else if (metric_exp < -10'sd30) begin
      metric_o = '0;
    end else begin
      scaled   = 48'(metric_quo_q) >> (-metric_exp);
      metric_o = scaled[15:0];
    end
  end

  assign offset_o = grid_offset;
  assign busy_o   = (state_q != FnIdle);
  assign done_o   = (state_q == FnDone);

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == FnIdle)
  else $error("fine timing started while busy");
  dividers_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      div_start |-> !vertex_busy && !metric_busy)
  else $error("fine timing divider still busy");
`endif

endmodule
