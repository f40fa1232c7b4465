// Ring reader that rotates out the carrier Doppler and fills the input window.
module eu_rs_fetch
  import eu_pkg::*;
#(
    parameter  eu_cfg_t     Cfg          = EuCfgDefault,
    parameter  type         mem_req_t    = eu_mem_req_t,
    parameter  type         mem_rsp_t    = eu_mem_rsp_t,
    parameter  int unsigned RelWidth     = 20,
    parameter  int unsigned WinLog2      = 7,
    localparam int unsigned WinAddrWidth = WinLog2 + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic stop_i,
    input logic clear_i,  // command accepted, drop the last error
    input addr_t ring_base_i,
    input logic [4:0] ring_log2_i,
    input frame_idx_t first_frame_i,
    input logic [RelWidth-1:0] last_rel_i,  // last frame to read, from first_frame_i
    input logic [31:0] phase_base_i,  // first_frame_i - i0, low bits
    input logic signed [31:0] cd_step_i,
    input frame_idx_t commit_ptr_i,
    input logic [RelWidth-1:0] low_needed_i,  // oldest frame the filter still reads
    output mem_req_t rd_req_o,
    input mem_rsp_t rd_rsp_i,
    output logic win_we_o,
    output logic [WinAddrWidth-1:0] win_waddr_o,
    output data_t win_wdata_o,
    output logic [RelWidth:0] frames_written_o,
    output logic idle_o,
    output logic error_o
);

  // SIZES
  localparam int unsigned WinFrames = 1 << WinLog2;
  localparam int unsigned FramesPerBurst = 8;
  localparam int unsigned OutstandingWidth = $clog2(Cfg.MemOutstanding + 1);
  localparam int unsigned DigitSteps = 16;  // two multiplier bits a cycle
  localparam int unsigned Lanes = 4;

  typedef logic [RelWidth:0] rel_t;
  typedef logic [WinAddrWidth-1:0] tag_t;

  typedef enum logic [1:0] {
    FetchIdle,
    FetchPlan,
    FetchWait,
    FetchIssue
  } fetch_state_e;

  fetch_state_e                        state_q;
  rel_t                                cursor_rel_q;
  frame_idx_t                          cursor_abs_q;
  logic         [                 3:0] plan_frames_q;
  rel_t                                plan_end_rel_q;
  frame_idx_t                          plan_end_abs_q;
  logic                                ar_valid_q;
  addr_t                               ar_addr_q;
  logic         [                 3:0] ar_len_q;
  logic         [OutstandingWidth-1:0] outstanding_q;
  logic                                ar_fire;
  logic                                r_fire;
  logic                                r_done;
  rel_t                                remaining;
  logic         [                 3:0] to_boundary;
  logic         [                19:0] slot_mask;
  logic         [                19:0] slot;
  rel_t                                window_limit;
  logic                                mul_busy_q;  // first frame's phase product under way

  assign ar_fire      = ar_valid_q && rd_rsp_i.ar_ready;
  assign r_fire       = rd_rsp_i.r_valid;
  assign r_done       = r_fire && rd_rsp_i.r_last;

  assign remaining    = rel_t'(last_rel_i) + rel_t'(1) - cursor_rel_q;
  assign to_boundary  = 4'(FramesPerBurst) - {1'b0, cursor_abs_q[2:0]};
  assign slot_mask    = 20'((32'd1 << ring_log2_i) - 32'd1);
  assign window_limit = rel_t'(low_needed_i) + rel_t'(WinFrames);
  assign slot         = cursor_abs_q[19:0] & slot_mask;

  // BURST PLANNING AND ISSUE
  // Bursts end on multiples of eight frames, so none crosses the ring end or a 4 KB line.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= FetchIdle;
      cursor_rel_q   <= '0;
      cursor_abs_q   <= '0;
      plan_frames_q  <= '0;
      plan_end_rel_q <= '0;
      plan_end_abs_q <= '0;
      ar_valid_q     <= 1'b0;
      ar_addr_q      <= '0;
      ar_len_q       <= '0;
    end else begin
      case (state_q)
        FetchIdle: begin
          if (start_i) begin
            cursor_rel_q <= '0;
            cursor_abs_q <= first_frame_i;
            state_q      <= FetchPlan;
          end
        end

        FetchPlan: begin
          if (stop_i || cursor_rel_q > rel_t'(last_rel_i)) begin
            state_q <= FetchIdle;
          end else begin
            plan_frames_q <= (remaining < rel_t'(to_boundary)) ? 4'(remaining) : to_boundary;
            plan_end_rel_q <= cursor_rel_q
                + ((remaining < rel_t'(to_boundary)) ? remaining : rel_t'(to_boundary));
            plan_end_abs_q <= cursor_abs_q
                + ((remaining < rel_t'(to_boundary)) ? frame_idx_t'(remaining)
                                                      : frame_idx_t'(to_boundary));
            ar_addr_q <= ring_base_i + (addr_t'(slot) << 5);
            state_q <= FetchWait;
          end
        end

        FetchWait: begin
          ar_len_q <= 4'((5'(plan_frames_q) << 1) - 5'd1);
          if (stop_i) begin
            state_q <= FetchIdle;
          end else if (plan_end_abs_q <= commit_ptr_i && plan_end_rel_q <= window_limit
                       && outstanding_q < OutstandingWidth'(Cfg.MemOutstanding) && !mul_busy_q)
              begin
            ar_valid_q <= 1'b1;
            state_q    <= FetchIssue;
          end
        end

        default: begin
          if (ar_fire) begin
            ar_valid_q   <= 1'b0;
            cursor_rel_q <= plan_end_rel_q;
            cursor_abs_q <= plan_end_abs_q;
            state_q      <= FetchPlan;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (ar_fire && !r_done) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (r_done && !ar_fire) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  always_comb begin
    rd_req_o          = '0;
    rd_req_o.ar_valid = ar_valid_q;
    rd_req_o.ar_addr  = ar_addr_q;
    rd_req_o.ar_len   = ar_len_q;
    rd_req_o.r_ready  = 1'b1;
    rd_req_o.b_ready  = 1'b1;
  end

  // Beats between the read port and the window; after an abort they must land before
  // the next block resets the fill count.
  logic [5:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (r_fire && !win_we_o) begin
      in_flight_q <= in_flight_q + 1'b1;
    end else if (win_we_o && !r_fire) begin
      in_flight_q <= in_flight_q - 1'b1;
    end
  end

  assign idle_o = (state_q == FetchIdle) && (outstanding_q == '0) && (in_flight_q == '0);

  // ROTATION PHASE
  // The phase of frame i is -cd_step (i - i0) modulo one cycle, taken from the frame index so
  // that every block and channel sees the same ramp. The product for the block's first frame is
  // formed two bits a cycle after the start, which holds back the first read by 16 cycles, and
  // each later frame adds one step.
  logic [31:0] mul_a_q;
  logic [31:0] mul_triple_q;
  logic [31:0] mul_b_q;
  logic [31:0] mul_acc_q;
  logic [ 3:0] mul_step_q;
  logic [31:0] mul_addend;

  always_comb begin
    case (mul_b_q[1:0])
      2'd0: mul_addend = '0;
      2'd1: mul_addend = mul_a_q;
      2'd2: mul_addend = mul_a_q << 1;
      default: mul_addend = mul_triple_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_busy_q <= 1'b0;
      mul_step_q <= '0;
    end else if (start_i) begin
      mul_busy_q <= 1'b1;
      mul_step_q <= '0;
    end else if (mul_busy_q) begin
      mul_step_q <= mul_step_q + 1'b1;
      if (32'(mul_step_q) == DigitSteps - 1) begin
        mul_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      mul_a_q      <= phase_base_i;
      mul_triple_q <= phase_base_i + (phase_base_i << 1);
      mul_b_q      <= cd_step_i;
      mul_acc_q    <= '0;
    end else if (mul_busy_q) begin
      mul_a_q      <= mul_a_q << 2;
      mul_triple_q <= mul_triple_q << 2;
      mul_b_q      <= mul_b_q >> 2;
      mul_acc_q    <= mul_acc_q + mul_addend;
    end
  end

  // RETURNED BEATS
  // Beats come back in frame order, low half first, so a counter names each one.
  rel_t        rx_rel_q;
  logic        rx_half_q;
  logic [31:0] rx_phase_q;  // cd_step (i - i0) of the frame
  logic        error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_rel_q   <= '0;
      rx_half_q  <= 1'b0;
      rx_phase_q <= '0;
    end else if (start_i) begin
      rx_rel_q  <= '0;
      rx_half_q <= 1'b0;
    end else begin
      if (mul_busy_q) begin
        rx_phase_q <= mul_acc_q + mul_addend;
      end
      if (r_fire) begin
        rx_half_q <= !rx_half_q;
        if (rx_half_q) begin
          rx_rel_q   <= rx_rel_q + 1'b1;
          rx_phase_q <= rx_phase_q + cd_step_i;
        end
      end
    end
  end

  // Cleared at the accept rather than the start, which a command aborted in its setup never
  // reaches.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else if (clear_i) begin
      error_q <= 1'b0;
    end else if (r_fire && rd_rsp_i.r_resp != AxiRespOkay) begin
      error_q <= 1'b1;
    end
  end

  assign error_o = error_q;

  // BEAT REGISTER
  logic  [31:0] rotate_phase_q;
  logic         beat_valid_q;
  tag_t         beat_tag_q;
  data_t        beat_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= r_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_tag_q     <= {rx_rel_q[WinLog2-1:0], rx_half_q};
    beat_data_q    <= rd_rsp_i.r_data;
    rotate_phase_q <= 32'd0 - rx_phase_q;
  end

  // CORDIC LANES
  // The four channels of a beat share one phase, so they share the CORDIC's angle path.
  logic                                     rotated_valid;
  tag_t                                     rotated_tag;
  logic signed [Lanes-1:0][SampleWidth-1:0] lane_x;
  logic signed [Lanes-1:0][SampleWidth-1:0] lane_y;
  logic signed [Lanes-1:0][SampleWidth-1:0] rotated_x;
  logic signed [Lanes-1:0][SampleWidth-1:0] rotated_y;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign lane_x[lane] = beat_data_q[32*lane+:16];
    assign lane_y[lane] = beat_data_q[32*lane+16+:16];
  end

  eu_cordic #(
      .Lanes(Lanes),
      .Width(SampleWidth),
      .tag_t(tag_t)
  ) u_rotator (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(beat_valid_q),
      .x_i    (lane_x),
      .y_i    (lane_y),
      .phase_i(rotate_phase_q),
      .tag_i  (beat_tag_q),
      .valid_o(rotated_valid),
      .x_o    (rotated_x),
      .y_o    (rotated_y),
      .tag_o  (rotated_tag)
  );

  // WINDOW WRITE
  always_comb begin
    win_wdata_o = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      win_wdata_o[32*lane+:16]    = rotated_x[lane];
      win_wdata_o[32*lane+16+:16] = rotated_y[lane];
    end
  end

  assign win_we_o    = rotated_valid;
  assign win_waddr_o = rotated_tag;

  rel_t written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (start_i) begin
      written_q <= '0;
    end else if (rotated_valid && rotated_tag[0]) begin
      written_q <= written_q + 1'b1;
    end
  end

  assign frames_written_o = written_q;

  // ASSERTIONS
  // The ring writer's committed pointer must cover every frame requested.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ar_valid_q || plan_end_abs_q <= commit_ptr_i)
  else $error("%m: ring read beyond the committed pointer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_fire || outstanding_q != '0)
  else $error("%m: read beat with no burst outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_fire && mul_busy_q))
  else $error("%m: read beat before the first frame's phase is known");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i || idle_o)
  else $error("%m: command accepted with reads outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= OutstandingWidth'(Cfg.MemOutstanding))
  else $error("%m: too many reads outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(win_we_o && !r_fire && in_flight_q == '0))
  else $error("%m: window write with no beat in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ar_valid_q || 9'(ar_addr_q[7:0]) + ((9'(ar_len_q) + 9'd1) << 4) <= 9'd256)
  else $error("%m: ring burst crosses an eight-frame boundary");

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_q && !rd_rsp_i.ar_ready |=> ar_valid_q && $stable(
      ar_addr_q
  ) && $stable(
      ar_len_q
  ))
  else $error("%m: AR changed while stalled");
`endif

endmodule
