// Fine timing of one chosen peak from the per-hydrophone correlations at -4 to +4 lags.
module eu_dr_fine
  import eu_pkg::*;
#(
    localparam int unsigned CorrWidth  = 37,
    localparam int unsigned PowerWidth = 42
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic stop_i,
    input logic [CorrWidth-1:0] spread_i,  // magnitude bits of the snapshot, held until done_o
    // snapshot reads, one lag of every hydrophone one cycle after the request
    output logic read_o,
    output logic [3:0] read_lag_o,
    input logic [NumCh-1:0][2*CorrWidth-1:0] word_i,
    output logic grid_valid_o,
    output logic [PowerWidth-1:0] grid_power_o,
    output logic done_o,
    output logic signed [10:0] offset_o  // 1/256 sample
);

  localparam int unsigned OpWidth = 18;
  localparam int signed GridHalf = 16;

  typedef logic signed [CorrWidth-1:0] corr_t;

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
    int bits;
    bits = 0;
    for (int i = 0; i < CorrWidth; i++) begin
      if (spread_i[i]) begin
        bits = i + 1;
      end
    end
    scale_shift = (bits + 1 > OpWidth) ? 6'(bits + 1 - OpWidth) : '0;
  end

  // GRID AND VERTEX
  logic                      div_start;
  logic                      grid_done;
  logic        [        3:0] lag;
  logic                      lag_valid;
  logic signed [OpWidth-1:0] op_re;
  logic signed [OpWidth-1:0] op_im;
  logic                      edge_point;
  logic                      vertex_done;
  logic                      power_valid;

  // SNAPSHOT READS
  // The word of a tap is read in the cycle before its issue, so the address comes from the
  // next grid position. Taps outside the snapshot read nothing and take zero in the grid.
  logic signed [        5:0] next_point;
  logic        [        2:0] next_tap;
  logic signed [        5:0] next_rel;

  always_comb begin
    next_point = point_q;
    next_tap   = tap_q + 1'b1;
    if (tap_q == 3'd7 && channel_q == 3'd7) begin
      next_point = point_q + 1'b1;
    end
    if (state_q == FnScale) begin
      next_point = -6'(GridHalf);
      next_tap   = '0;
    end
  end

  assign next_rel = (next_point >>> 4) - 6'sd3 + $signed({3'b000, next_tap});
  assign read_o     = (state_q == FnScale || (issue && !point_last))
                      && next_rel >= -6'sd4 && next_rel <= 6'sd4;
  assign read_lag_o = 4'(next_rel + 6'sd4);

  always_comb begin
    corr_t part_re;
    corr_t part_im;
    part_re = word_i[channel_q][2*CorrWidth-1:CorrWidth];
    part_im = word_i[channel_q][CorrWidth-1:0];
    op_re   = OpWidth'(part_re >>> shift_q);
    op_im   = OpWidth'(part_im >>> shift_q);
  end

  eu_fine_grid #(
      .Channels  (NumCh),
      .PowerWidth(PowerWidth)
  ) u_grid (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (state_q == FnScale),
      .flush_i       (stop_i),
      .issue_i       (issue),
      .point_i       (point_q),
      .channel_i     (channel_q),
      .tap_i         (tap_q),
      .lag_o         (lag),
      .lag_valid_o   (lag_valid),
      .op_re_i       (op_re),
      .op_im_i       (op_im),
      .power_valid_o (power_valid),
      .power_o       (grid_power_o),
      .grid_done_o   (grid_done),
      .vertex_start_i(div_start),
      .edge_o        (edge_point),
      .vertex_busy_o (),
      .vertex_done_o (vertex_done),
      .offset_o      (offset_o)
  );

  assign grid_valid_o = power_valid;
  assign div_start    = state_q == FnDrain && grid_done;

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= FnIdle;
      point_q   <= '0;
      channel_q <= '0;
      tap_q     <= '0;
      shift_q   <= '0;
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
            state_q <= edge_point ? FnDone : FnDivide;
          end
        end
        FnDivide: begin
          if (vertex_done) begin
            state_q <= FnDone;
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

  assign done_o = state_q == FnDone;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == FnIdle)
  else $error("%m: fine timing started while busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && lag_valid |-> $past(
      read_o
  ) && $past(
      read_lag_o
  ) == lag)
  else $error("%m: grid tap without its snapshot read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      power_valid |-> state_q == FnRun || state_q == FnDrain)
  else $error("%m: grid power outside a run");

endmodule
