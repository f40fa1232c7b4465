// Fine timing of one chosen peak from the per-hydrophone correlations at -4 to +4 lags.
module eu_dr_fine
  import eu_pkg::*;
#(
    localparam int unsigned CorrWidth  = 37,
    localparam int unsigned SnapLen    = 9,
    localparam int unsigned PowerWidth = 42
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic stop_i,
    input logic [SnapLen-1:0][NumCh-1:0][2*CorrWidth-1:0] snap_i,  // held until done_o
    output logic grid_valid_o,
    output logic [PowerWidth-1:0] grid_power_o,
    output logic done_o,
    output logic signed [10:0] offset_o  // 1/256 sample
);

  localparam int unsigned OpWidth = 18;
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned ProdWidth = OpWidth + CoefWidth;
  localparam int unsigned AccWidth = ProdWidth + 3;
  localparam int unsigned FineWidth = 19;
  localparam int signed GridHalf = 16;

  typedef logic signed [CorrWidth-1:0] corr_t;
  typedef logic signed [OpWidth-1:0] op_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [FineWidth-1:0] fine_t;
  typedef logic [PowerWidth-1:0] power_t;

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
  logic        [2:0] channel_q;
  logic        [2:0] tap_q;
  logic              issue;
  logic              point_last;

  assign issue      = state_q == FnRun;
  assign point_last = point_q == 6'(GridHalf) && channel_q == 3'd7 && tap_q == 3'd7;

  // SNAPSHOT SCALE
  // One shift for every channel, so the largest part fits 18 bits and the channels keep
  // their relative weight.
  logic [5:0] scale_shift;

  always_comb begin
    logic [CorrWidth-1:0] spread;
    int                   bits;
    spread = '0;
    for (int lag = 0; lag < SnapLen; lag++) begin
      for (int ch = 0; ch < NumCh; ch++) begin
        corr_t part_re;
        corr_t part_im;
        part_re = snap_i[lag][ch][2*CorrWidth-1:CorrWidth];
        part_im = snap_i[lag][ch][CorrWidth-1:0];
        spread |= part_re ^ {CorrWidth{part_re[CorrWidth-1]}};
        spread |= part_im ^ {CorrWidth{part_im[CorrWidth-1]}};
      end
    end
    bits = 0;
    for (int i = 0; i < CorrWidth; i++) begin
      if (spread[i]) begin
        bits = i + 1;
      end
    end
    scale_shift = (bits + 1 > OpWidth) ? 6'(bits + 1 - OpWidth) : '0;
  end

  // TAP ISSUE
  logic signed [ 5:0] sample_rel;
  logic        [ 3:0] phase;
  logic signed [15:0] coef;

  assign phase      = point_q[3:0];
  assign sample_rel = (point_q >>> 4) - 6'sd3 + $signed({3'b000, tap_q});

  eu_det_fd_rom u_rom (
      .phase_i(phase),
      .tap_i  (tap_q),
      .coef_o (coef)
  );

  logic               op_valid_q;
  logic               op_first_q;
  logic               op_last_q;
  logic               op_point_end_q;
  op_t                op_re_q;
  op_t                op_im_q;
  logic signed [15:0] coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= issue && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    op_first_q     <= tap_q == '0;
    op_last_q      <= tap_q == 3'd7;
    op_point_end_q <= tap_q == 3'd7 && channel_q == 3'd7;
    coef_q         <= coef;
    if (sample_rel >= -6'sd4 && sample_rel <= 6'sd4) begin
      corr_t part_re;
      corr_t part_im;
      part_re = snap_i[4'(sample_rel+6'sd4)][channel_q][2*CorrWidth-1:CorrWidth];
      part_im = snap_i[4'(sample_rel+6'sd4)][channel_q][CorrWidth-1:0];
      op_re_q <= OpWidth'(part_re >>> shift_q);
      op_im_q <= OpWidth'(part_im >>> shift_q);
    end else begin
      op_re_q <= '0;
      op_im_q <= '0;
    end
  end

  // INTERPOLATE ONE CHANNEL
  logic                        prod_valid_q;
  logic                        prod_first_q;
  logic                        prod_last_q;
  logic                        prod_point_end_q;
  logic signed [ProdWidth-1:0] prod_re_q;
  logic signed [ProdWidth-1:0] prod_im_q;
  logic                        acc_done_q;
  logic                        acc_point_end_q;
  acc_t                        acc_re_q;
  acc_t                        acc_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      acc_done_q   <= 1'b0;
    end else begin
      prod_valid_q <= op_valid_q && !stop_i;
      acc_done_q   <= prod_valid_q && prod_last_q && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    prod_first_q     <= op_first_q;
    prod_last_q      <= op_last_q;
    prod_point_end_q <= op_point_end_q;
    prod_re_q        <= op_re_q * coef_q;
    prod_im_q        <= op_im_q * coef_q;
    if (prod_valid_q) begin
      acc_re_q        <= (prod_first_q ? '0 : acc_re_q) + AccWidth'(prod_re_q);
      acc_im_q        <= (prod_first_q ? '0 : acc_im_q) + AccWidth'(prod_im_q);
      acc_point_end_q <= prod_point_end_q;
    end
  end

  // CHANNEL POWER AND GRID SUM
  logic                     fine_valid_q;
  logic                     fine_end_q;
  fine_t                    fine_re_q;
  fine_t                    fine_im_q;
  logic                     square_valid_q;
  logic                     square_end_q;
  logic   [2*FineWidth-1:0] square_re_q;
  logic   [2*FineWidth-1:0] square_im_q;
  logic                     sum_first_q;
  power_t                   sum_q;
  logic                     power_valid_q;
  power_t                   power_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_valid_q   <= 1'b0;
      square_valid_q <= 1'b0;
      power_valid_q  <= 1'b0;
      sum_first_q    <= 1'b1;
    end else if (stop_i) begin
      fine_valid_q   <= 1'b0;
      square_valid_q <= 1'b0;
      power_valid_q  <= 1'b0;
      sum_first_q    <= 1'b1;
    end else begin
      fine_valid_q   <= acc_done_q;
      square_valid_q <= fine_valid_q;
      power_valid_q  <= square_valid_q && square_end_q;
      if (square_valid_q) begin
        sum_first_q <= square_end_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fine_re_q    <= FineWidth'(acc_re_q >>> (CoefWidth - 2));
    fine_im_q    <= FineWidth'(acc_im_q >>> (CoefWidth - 2));
    fine_end_q   <= acc_point_end_q;
    square_re_q  <= (2 * FineWidth)'(fine_re_q) * (2 * FineWidth)'(fine_re_q);
    square_im_q  <= (2 * FineWidth)'(fine_im_q) * (2 * FineWidth)'(fine_im_q);
    square_end_q <= fine_end_q;
    if (square_valid_q) begin
      sum_q <= (sum_first_q ? '0 : sum_q) + PowerWidth'(square_re_q) + PowerWidth'(square_im_q);
    end
  end

  assign power_q      = sum_q;
  assign grid_valid_o = power_valid_q;
  assign grid_power_o = sum_q;

  // FINE MAXIMUM
  // Grid powers arrive in order, so the left neighbour is the previous power and the
  // right neighbour the next one.
  logic signed [5:0] arrive_q;
  logic signed [5:0] best_point_q;
  power_t            prev_q;
  power_t            best_q;
  power_t            left_q;
  power_t            right_q;
  logic              want_right_q;

  always_ff @(posedge clk_i) begin
    if (state_q == FnScale) begin
      arrive_q     <= -6'(GridHalf);
      want_right_q <= 1'b0;
    end else if (power_valid_q) begin
      arrive_q <= arrive_q + 1'b1;
      prev_q   <= power_q;
      if (arrive_q == -6'(GridHalf) || power_q > best_q) begin
        best_q       <= power_q;
        best_point_q <= arrive_q;
        left_q       <= prev_q;
        want_right_q <= 1'b1;
      end else if (want_right_q) begin
        right_q      <= power_q;
        want_right_q <= 1'b0;
      end
    end
  end

  // PARABOLA VERTEX
  logic                  div_start;
  logic                  edge_point;
  logic [PowerWidth+4:0] vertex_num;
  logic [PowerWidth+1:0] vertex_den;
  logic                  vertex_done;
  logic                  vertex_busy;
  logic [           5:0] vertex_quo;
  logic [           5:0] vertex_quo_q;
  logic                  right_larger;

  assign div_start = state_q == FnDrain && arrive_q == 6'(GridHalf + 1);
  assign edge_point = best_point_q == -6'(GridHalf) || best_point_q == 6'(GridHalf);
  assign right_larger = right_q > left_q;
  assign vertex_num   = right_larger ? (PowerWidth + 5)'(right_q - left_q) << 4
                                     : (PowerWidth + 5)'(left_q - right_q) << 4;
  assign vertex_den   = ((PowerWidth + 2)'(best_q) << 1) - (PowerWidth + 2)'(left_q)
                        - (PowerWidth + 2)'(right_q);

  eu_div #(
      .NumWidth(PowerWidth + 5),
      .DenWidth(PowerWidth + 2),
      .QuoWidth(6)
  ) u_vertex_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start && !edge_point),
      .num_i     (vertex_num),
      .den_i     (vertex_den),
      .busy_o    (vertex_busy),
      .done_o    (vertex_done),
      .quo_o     (vertex_quo),
      .rem_o     (),
      .div_zero_o()
  );

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= FnIdle;
      point_q      <= '0;
      channel_q    <= '0;
      tap_q        <= '0;
      shift_q      <= '0;
      vertex_quo_q <= '0;
    end else begin
      unique case (state_q)
        FnIdle: begin
          if (start_i) begin
            state_q <= FnScale;
          end
        end
        FnScale: begin
          shift_q   <= scale_shift;
          point_q   <= -6'(GridHalf);
          channel_q <= '0;
          tap_q     <= '0;
          state_q   <= FnRun;
        end
        FnRun: begin
          tap_q <= tap_q + 1'b1;
          if (tap_q == 3'd7) begin
            channel_q <= channel_q + 1'b1;
            if (channel_q == 3'd7) begin
              point_q <= point_q + 1'b1;
            end
          end
          if (point_last) begin
            state_q <= FnDrain;
          end
        end
        FnDrain: begin
          if (div_start) begin
            vertex_quo_q <= '0;
            state_q      <= edge_point ? FnDone : FnDivide;
          end
        end
        FnDivide: begin
          if (vertex_done) begin
            vertex_quo_q <= vertex_quo;
            state_q      <= FnDone;
          end
        end
        FnDone: begin
          state_q <= FnIdle;
        end
        default: state_q <= FnIdle;
      endcase
      if (stop_i && state_q != FnIdle) begin
        state_q <= FnIdle;
      end
    end
  end

  // RESULT
  logic signed [10:0] vertex_step;

  assign vertex_step = right_larger ? (11'(vertex_quo_q) + 11'sd1) >>> 1
                                    : -((11'(vertex_quo_q) + 11'sd1) >>> 1);
  assign offset_o = 11'(best_point_q) * 11'sd16 + (edge_point ? 11'sd0 : vertex_step);
  assign done_o = state_q == FnDone;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == FnIdle)
  else $error("%m: fine timing started while busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !vertex_busy)
  else $error("%m: vertex divider still busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) vertex_done |-> vertex_quo <= 6'd16)
  else $error("%m: parabola vertex outside half a fine step");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      power_valid_q |-> state_q == FnRun || state_q == FnDrain)
  else $error("%m: grid power outside a run");

endmodule
