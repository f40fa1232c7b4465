// Hold window tracker: first crossing, normalized maximum and peak snapshot.
module eu_det_track
  import eu_pkg::*;
  import eu_det_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault,
    parameter bit KeepCorr = 1'b0  // keeps E_x E_ref and the correlation of the profile
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic [11:0] hold_i,
    // results of this reference
    input logic valid_i,
    input logic accept_i,
    input logic cross_i,
    input logic slot_i,
    input frame_idx_t pos_i,
    input cplx_corr_t corr_i,
    input det_float_t power_i,
    input det_float_t norm_i,
    // hand-over
    input logic claim_i,
    input logic release_i,
    output logic start_o,  // a hold window opens on the next edge
    output logic busy_o,  // hold window or snapshot still running
    output logic done_o,  // peak ready, not yet claimed
    output logic claimed_o,
    output det_peak_t peak_o,
    output det_snap_t snap_o,
    // hold window profile
    output frame_idx_t first_o,  // position of the first crossing
    output logic profile_we_o,  // |c|^2 at a profile position
    output logic [ProfileLog2-1:0] profile_waddr_o,
    output det_float_t profile_wdata_o,
    output logic [ProfileLen-1:0] profile_valid_o,
    output logic signed [ExpWidth-1:0] profile_top_o,  // largest exponent in the profile
    input logic profile_re_i,  // profile store read, with KeepCorr
    input logic [ProfileLog2-1:0] profile_raddr_i,
    output det_float_t profile_power_o,
    output det_float_t profile_norm_o,  // E_x E_ref
    input logic [CorrRamLog2-1:0] corr_addr_i,  // correlation store read, with KeepCorr
    output logic [2*CorrWidth-1:0] corr_data_o
);

  typedef enum logic [2:0] {
    TrIdle,
    TrHold,
    TrCapture,
    TrDone,
    TrClaimed
  } track_state_e;

  track_state_e state_q;
  logic push;
  logic [2:0] countdown_q;  // pushes still needed after the best sample
  logic snap_take_q;
  logic [SnapLen-1:0][2*CorrWidth-1:0] window_q;  // index 0 is the newest
  logic [SnapLen-1:0] window_valid_q;
  frame_idx_t last_pos_q;
  frame_idx_t hold_end_q;
  det_peak_t peak_q;
  det_snap_t snap_q;

  assign push = valid_i && accept_i;

  // SAMPLE WINDOW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
      last_pos_q     <= '0;
    end else if (clear_i) begin
      window_valid_q <= '0;
    end else if (push) begin
      if (window_valid_q[0] && pos_i != last_pos_q + 1'b1) begin
        window_valid_q <= SnapLen'(1);
      end else begin
        window_valid_q <= {window_valid_q[SnapLen-2:0], 1'b1};
      end
      last_pos_q <= pos_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      window_q <= {window_q[SnapLen-2:0], corr_i.re, corr_i.im};
    end
  end

  // COMPARE PIPELINE
  logic                       step_b_q;
  logic                       step_c_q;
  logic                       cross_q;
  logic                       slot_q;
  frame_idx_t                 pos_q;
  det_float_t                 power_q;
  det_float_t                 norm_q;
  logic        [        31:0] new_product_q;
  logic        [        31:0] best_product_q;
  logic signed [ExpWidth-1:0] new_exp_q;
  logic signed [ExpWidth-1:0] best_exp_q;
  logic                       greater;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_b_q <= 1'b0;
      step_c_q <= 1'b0;
    end else begin
      step_b_q <= push && !clear_i;
      step_c_q <= step_b_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      cross_q <= cross_i;
      slot_q  <= slot_i;
      pos_q   <= pos_i;
      power_q <= power_i;
      norm_q  <= norm_i;
    end
    new_product_q  <= power_q.man * peak_q.norm.man;
    best_product_q <= peak_q.power.man * norm_q.man;
    new_exp_q      <= power_q.exp + peak_q.norm.exp;
    best_exp_q     <= peak_q.power.exp + norm_q.exp;
  end

  // Ties keep the earlier sample.
  always_comb begin
    logic new_zero;
    logic best_zero;
    new_zero = power_q.zero || norm_q.zero;
    best_zero = peak_q.power.zero || peak_q.norm.zero;
    greater = !new_zero && (best_zero || float_gt(product_float(new_product_q, new_exp_q, 1'b0),
                                                  product_float(best_product_q, best_exp_q, 1'b0)));
  end

  // HOLD PROFILE
  // Every sample from the first crossing until the peak is final is kept, up to
  // ProfileLen positions.
  frame_idx_t                   first_q;
  frame_idx_t                   offset;
  logic                         profile_first;
  logic                         profile_write;
  logic        [ProfileLen-1:0] profile_valid_q;
  logic signed [  ExpWidth-1:0] profile_top_q;

  assign offset = pos_q - first_q;
  assign profile_first = step_c_q && state_q == TrIdle && cross_q;
  assign profile_write = step_c_q && (state_q == TrHold || state_q == TrCapture)
                         && offset < FrameIdxWidth'(ProfileLen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      profile_valid_q <= '0;
    end else if (clear_i) begin
      profile_valid_q <= '0;
    end else if (step_c_q && state_q == TrIdle && cross_q) begin
      profile_valid_q <= ProfileLen'(1);
    end else if (profile_write) begin
      profile_valid_q[offset[5:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_c_q && state_q == TrIdle && cross_q) begin
      first_q       <= pos_q;
      profile_top_q <= power_q.exp;
    end else if (profile_write) begin
      if (!power_q.zero && power_q.exp > profile_top_q) begin
        profile_top_q <= power_q.exp;
      end
    end
  end

  assign first_o         = first_q;
  assign profile_we_o    = profile_first || profile_write;
  assign profile_waddr_o = profile_first ? '0 : offset[ProfileLog2-1:0];
  assign profile_wdata_o = power_q;
  assign profile_valid_o = profile_valid_q;
  assign profile_top_o   = profile_top_q;

  if (KeepCorr) begin : g_corr
    logic corr_write;

    // PROFILE STORE
    // Reads come only while the tracker is claimed, which never writes its profile.
    eu_ram_sp #(
        .Depth(ProfileLen),
        .Width(2 * $bits(det_float_t))
    ) u_profile_store (
        .clk_i  (clk_i),
        .ce_i   (profile_we_o || profile_re_i),
        .we_i   (profile_we_o),
        .addr_i (profile_we_o ? profile_waddr_o : profile_raddr_i),
        .wdata_i({power_q, norm_q}),
        .rdata_o({profile_power_o, profile_norm_o})
    );

    // The store is circular until a crossing, then keeps the positions of the
    // profile and the four before it until the tracker is free again.
    assign corr_write = push && (state_q == TrIdle || index_diff(
        pos_i, first_q
    ) < $signed(
        48'(ProfileLen + 4)
    ));

    eu_ram_1r1w #(
        .Depth(1 << CorrRamLog2),
        .Width(2 * CorrWidth)
    ) u_corr_store (
        .clk_i  (clk_i),
        .we_i   (corr_write),
        .waddr_i(pos_i[CorrRamLog2-1:0]),
        .wdata_i({corr_i.re, corr_i.im}),
        .re_i   (1'b1),
        .raddr_i(corr_addr_i),
        .rdata_o(corr_data_o)
    );

  end else begin : g_no_corr
    assign profile_power_o = '0;
    assign profile_norm_o  = '0;
    assign corr_data_o     = '0;
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= TrIdle;
      countdown_q <= '0;
      snap_take_q <= 1'b0;
      hold_end_q  <= '0;
    end else if (clear_i) begin
      if (state_q != TrClaimed) begin
        state_q <= TrIdle;
      end
      countdown_q <= '0;
      snap_take_q <= 1'b0;
    end else begin
      snap_take_q <= 1'b0;
      if (push && (state_q == TrHold || state_q == TrCapture) && countdown_q != '0) begin
        countdown_q <= countdown_q - 1'b1;
        snap_take_q <= (countdown_q == 3'd1);
      end

      unique case (state_q)
        TrIdle: begin
          if (step_c_q && cross_q) begin
            state_q     <= (hold_i == '0) ? TrCapture : TrHold;
            countdown_q <= 3'd4;
            hold_end_q  <= pos_q + FrameIdxWidth'(hold_i);
          end
        end
        TrHold: begin
          if (step_c_q) begin
            if (greater) begin
              countdown_q <= 3'd4;
            end
            if (index_diff(pos_q, hold_end_q) >= 0) begin
              state_q <= TrCapture;
            end
          end
        end
        TrCapture: begin
          if (countdown_q == '0 && !snap_take_q) begin
            state_q <= TrDone;
          end
        end
        TrDone: begin
          if (release_i) begin
            state_q <= TrIdle;
          end else if (claim_i) begin
            state_q <= TrClaimed;
          end
        end
        TrClaimed: begin
          if (release_i) begin
            state_q <= TrIdle;
          end
        end
        default: state_q <= TrIdle;
      endcase
    end
  end

  // PEAK RECORD
  always_ff @(posedge clk_i) begin
    if (step_c_q && ((state_q == TrIdle && cross_q) || (state_q == TrHold && greater))) begin
      peak_q.pos   <= pos_q;
      peak_q.power <= power_q;
      peak_q.norm  <= norm_q;
    end
    if (step_c_q && state_q == TrIdle && cross_q) begin
      peak_q.slot <= slot_q;
    end
    if (snap_take_q) begin
      for (int i = 0; i < SnapLen; i++) begin
        snap_q[i] <= window_valid_q[SnapLen-1-i] ? window_q[SnapLen-1-i] : '0;
      end
    end
  end

  assign start_o   = profile_first;
  assign busy_o    = (state_q == TrHold) || (state_q == TrCapture);
  assign done_o    = (state_q == TrDone);
  assign claimed_o = (state_q == TrClaimed);
  assign peak_o    = peak_q;
  assign snap_o    = snap_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  results_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |=> !push ##1 !push)
  else $error("tracker results closer than three cycles");
  profile_read_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) profile_re_i |-> !profile_we_o)
  else $error("tracker profile read while it is written");
  claim_only_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_i |-> state_q == TrDone)
  else $error("tracker claimed without a peak");
`endif

endmodule
