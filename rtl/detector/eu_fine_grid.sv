// Interpolation on the 1/16-sample grid and the parabola vertex of the fine maximum.
module eu_fine_grid #(
    parameter  int unsigned Channels   = 1,
    parameter  int unsigned PowerWidth = 39,
    localparam int unsigned OpWidth    = 18,
    localparam int unsigned ChanBits   = (Channels > 1) ? $clog2(Channels) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,         // a new search starts
    input  logic                         flush_i,         // drops the taps in flight
    input  logic                         issue_i,         // one tap of one channel
    input  logic signed [           5:0] point_i,         // -16 to 16
    input  logic        [  ChanBits-1:0] channel_i,
    input  logic        [           2:0] tap_i,
    output logic        [           3:0] lag_o,           // snapshot entry of the tap, 0 to 8
    output logic                         lag_valid_o,
    input  logic signed [   OpWidth-1:0] op_re_i,         // scaled snapshot entry at lag_o
    input  logic signed [   OpWidth-1:0] op_im_i,
    output logic                         power_valid_o,
    output logic        [PowerWidth-1:0] power_o,         // summed over the channels
    output logic                         grid_done_o,     // every grid power has arrived
    input  logic                         vertex_start_i,
    output logic                         edge_o,          // maximum on the edge of the grid
    output logic                         vertex_busy_o,
    output logic                         vertex_done_o,
    output logic signed [          10:0] offset_o         // 1/256 sample
);

  localparam int unsigned CoefWidth = 16;
  localparam int unsigned ProdWidth = OpWidth + CoefWidth;
  localparam int unsigned AccWidth = ProdWidth + 3;
  localparam int unsigned FineWidth = 19;
  localparam int signed GridHalf = 16;

  typedef logic signed [OpWidth-1:0] op_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [FineWidth-1:0] fine_t;
  typedef logic [PowerWidth-1:0] power_t;

  // TAP ISSUE
  logic signed [ 5:0] sample_rel;
  logic        [ 3:0] phase;
  logic signed [15:0] coef;
  logic               point_end;

  assign phase       = point_i[3:0];
  assign sample_rel  = (point_i >>> 4) - 6'sd3 + $signed({3'b000, tap_i});
  assign lag_o       = 4'(sample_rel + 6'sd4);
  assign lag_valid_o = sample_rel >= -6'sd4 && sample_rel <= 6'sd4;
  assign point_end   = tap_i == 3'd7 && channel_i == ChanBits'(Channels - 1);

  eu_det_fd_rom u_rom (
      .phase_i(phase),
      .tap_i  (tap_i),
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
      op_valid_q <= issue_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    op_first_q     <= tap_i == '0;
    op_last_q      <= tap_i == 3'd7;
    op_point_end_q <= point_end;
    coef_q         <= coef;
    if (lag_valid_o) begin
      op_re_q <= op_re_i;
      op_im_q <= op_im_i;
    end else begin
      op_re_q <= '0;
      op_im_q <= '0;
    end
  end

  // MULTIPLY AND ACCUMULATE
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
      prod_valid_q <= op_valid_q && !flush_i;
      acc_done_q   <= prod_valid_q && prod_last_q && !flush_i;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_valid_q   <= 1'b0;
      square_valid_q <= 1'b0;
      power_valid_q  <= 1'b0;
      sum_first_q    <= 1'b1;
    end else if (flush_i) begin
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

  assign power_valid_o = power_valid_q;
  assign power_o       = sum_q;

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
    if (clear_i) begin
      arrive_q     <= -6'(GridHalf);
      want_right_q <= 1'b0;
    end else if (power_valid_q) begin
      arrive_q <= arrive_q + 1'b1;
      prev_q   <= sum_q;
      if (arrive_q == -6'(GridHalf) || sum_q > best_q) begin
        best_q       <= sum_q;
        best_point_q <= arrive_q;
        left_q       <= prev_q;
        want_right_q <= 1'b1;
      end else if (want_right_q) begin
        right_q      <= sum_q;
        want_right_q <= 1'b0;
      end
    end
  end

  assign grid_done_o = arrive_q == 6'(GridHalf + 1);

  // PARABOLA VERTEX
  logic        [PowerWidth+4:0] vertex_num;
  logic        [PowerWidth+1:0] vertex_den;
  logic        [           5:0] vertex_quo;
  logic        [           5:0] vertex_quo_q;
  logic                         right_larger;
  logic signed [          10:0] vertex_step;

  assign edge_o = best_point_q == -6'(GridHalf) || best_point_q == 6'(GridHalf);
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
      .start_i   (vertex_start_i && !edge_o),
      .num_i     (vertex_num),
      .den_i     (vertex_den),
      .busy_o    (vertex_busy_o),
      .done_o    (vertex_done_o),
      .quo_o     (vertex_quo),
      .rem_o     (),
      .div_zero_o()
  );

  // A quotient that lands after a flush is overwritten at the next start, before it is used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vertex_quo_q <= '0;
    end else if (vertex_start_i) begin
      vertex_quo_q <= '0;
    end else if (vertex_done_o) begin
      vertex_quo_q <= vertex_quo;
    end
  end

  assign vertex_step = right_larger ? (11'(vertex_quo_q) + 11'sd1) >>> 1
                                    : -((11'(vertex_quo_q) + 11'sd1) >>> 1);
  assign offset_o = 11'(best_point_q) * 11'sd16 + (edge_o ? 11'sd0 : vertex_step);

  // ASSERTIONS
`ifndef SYNTHESIS
  divider_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vertex_start_i |-> !vertex_busy_o)
  else $error("%m: vertex divider still busy");
  vertex_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vertex_done_o |-> vertex_quo <= 6'd16)
  else $error("%m: parabola vertex outside half a fine step");
  point_in_grid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i |-> point_i >= -6'(GridHalf) && point_i <= 6'(GridHalf))
  else $error("%m: fine point outside the grid");
`endif

endmodule
