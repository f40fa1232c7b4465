// Same-path postamble peak by aligning the postamble profile with the preamble's.
module eu_det_align
  import eu_pkg::*;
  import eu_det_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    // preamble profile, its flags copied at start and its store held until done
    input  logic        [ ProfileLen-1:0] pre_valid_i,
    input  logic signed [   ExpWidth-1:0] pre_top_i,
    input  logic        [            5:0] pre_offset_i,  // preamble peak from its first crossing
    output logic                          pre_re_o,
    output logic        [ProfileLog2-1:0] pre_raddr_o,
    input  det_float_t                    pre_rdata_i,
    input  logic                          pre_wait_i,    // store taken by a tracker write
    // postamble tracker, held while it is claimed
    input  frame_idx_t                    post_first_i,
    input  logic        [ ProfileLen-1:0] post_valid_i,
    input  logic signed [   ExpWidth-1:0] post_top_i,
    output logic                          post_re_o,
    output logic        [ProfileLog2-1:0] post_raddr_o,
    input  det_float_t                    post_power_i,
    input  det_float_t                    post_norm_i,
    input  det_peak_t                     post_peak_i,
    input  det_snap_t                     post_snap_i,
    output logic        [CorrRamLog2-1:0] corr_addr_o,
    input  logic        [2*CorrWidth-1:0] corr_data_i,
    // result
    output logic                          busy_o,
    output logic                          done_o,
    output det_peak_t                     peak_o,
    output det_snap_t                     snap_o
);

  localparam int unsigned AccWidth = 38;
  localparam int signed Reach = LagReach;

  typedef enum logic [2:0] {
    AlIdle,
    AlScan,
    AlDrain,
    AlRefine,
    AlLoad,
    AlDone
  } align_state_e;

  align_state_e                  state_q;
  logic         [ProfileLen-1:0] pre_valid_q;
  logic signed  [  ExpWidth-1:0] pre_top_q;
  logic         [           5:0] pre_offset_q;
  logic signed  [           6:0] lag_q;
  logic         [           5:0] index_q;
  logic                          scan_last;

  assign scan_last = (lag_q == 7'(Reach)) && (index_q == 6'(ProfileLen - 1)) && !pre_wait_i;

  // Each profile is scaled to its own largest exponent.
  function automatic logic [15:0] linear(input det_float_t value,
                                         input logic signed [ExpWidth-1:0] top);
    logic signed [ExpWidth-1:0] drop;
    drop = top - value.exp;
    if (value.zero || drop > 10'sd15 || drop < 0) begin
      return '0;
    end
    return value.man >> drop;
  endfunction

  // LAG SCAN
  // Both profiles are read from their stores in the cycle of the index, and the terms are
  // formed a cycle later from the read data. The preamble store has one port, so the scan
  // holds its index for a cycle in which the preamble tracker writes, and drops that read.
  logic signed [         7:0] partner;
  logic                       pair_on;
  logic                       term_valid_q;  // profile reads in flight
  logic                       term_held_q;
  logic                       term_first_q;
  logic                       term_last_q;
  logic                       term_on_q;
  logic                       lin_valid_q;
  logic                       lin_first_q;
  logic                       lin_last_q;
  logic        [        15:0] pre_term_q;
  logic        [        15:0] post_term_q;
  logic                       prod_valid_q;
  logic                       prod_first_q;
  logic                       prod_last_q;
  logic        [        31:0] prod_q;
  logic        [AccWidth-1:0] acc_q;
  logic                       acc_done_q;
  logic signed [         6:0] acc_lag_q;
  logic signed [         6:0] prod_lag_q;
  logic signed [         6:0] lin_lag_q;
  logic signed [         6:0] term_lag_q;
  logic        [AccWidth-1:0] best_score_q;
  logic signed [         6:0] best_lag_q;
  logic                       best_set_q;

  assign partner = 8'(index_q) + 8'(lag_q);
  assign pair_on = partner >= 0 && partner < 8'sd64 && pre_valid_q[index_q]
                   && post_valid_i[partner[5:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
      term_held_q  <= 1'b0;
      lin_valid_q  <= 1'b0;
      prod_valid_q <= 1'b0;
      acc_done_q   <= 1'b0;
    end else begin
      term_valid_q <= (state_q == AlScan);
      term_held_q  <= pre_wait_i;
      lin_valid_q  <= term_valid_q && !term_held_q;
      prod_valid_q <= lin_valid_q;
      acc_done_q   <= prod_valid_q && prod_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    term_first_q <= (index_q == '0);
    term_last_q  <= (index_q == 6'(ProfileLen - 1));
    term_lag_q   <= lag_q;
    term_on_q    <= pair_on;
    lin_first_q  <= term_first_q;
    lin_last_q   <= term_last_q;
    lin_lag_q    <= term_lag_q;
    pre_term_q   <= term_on_q ? linear(pre_rdata_i, pre_top_q) : '0;
    post_term_q  <= term_on_q ? linear(post_power_i, post_top_i) : '0;
    prod_first_q <= lin_first_q;
    prod_last_q  <= lin_last_q;
    prod_lag_q   <= lin_lag_q;
    prod_q       <= pre_term_q * post_term_q;
    if (prod_valid_q) begin
      acc_q     <= (prod_first_q ? '0 : acc_q) + AccWidth'(prod_q);
      acc_lag_q <= prod_lag_q;
    end
  end

  // The first lag with the largest score wins.
  always_ff @(posedge clk_i) begin
    if (state_q == AlIdle) begin
      best_set_q <= 1'b0;
    end else if (acc_done_q && (!best_set_q || acc_q > best_score_q)) begin
      best_set_q   <= 1'b1;
      best_score_q <= acc_q;
      best_lag_q   <= acc_lag_q;
    end
  end

  // REFINE
  // The same path sits at the preamble peak's offset plus the lag. The largest
  // postamble sample within two positions of it is taken, at most the last four
  // profile positions excluded so its snapshot is complete. The four positions
  // before the first crossing are always in the store, because the postamble is
  // correlated from eight positions before its window opens. Each candidate is read
  // from the store and compared a cycle later with the best one so far.
  logic signed [7:0] same_index;
  logic        [2:0] refine_step_q;
  logic signed [7:0] candidate;
  logic              candidate_on;
  logic              compare_on_q;
  logic        [5:0] compare_index_q;
  logic              chosen_set_q;
  logic        [5:0] chosen_q;
  det_float_t        chosen_power_q;
  det_float_t        chosen_norm_q;

  assign same_index = 8'(pre_offset_q) + 8'(best_lag_q);
  assign candidate = same_index - 8'sd2 + 8'(refine_step_q);
  assign candidate_on = state_q == AlRefine && refine_step_q <= 3'd4 && candidate >= 8'sd0
                        && candidate <= $signed(
      8'(ProfileLen - 5)
  ) && post_valid_i[candidate[5:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_on_q <= 1'b0;
    end else begin
      compare_on_q <= candidate_on;
    end
  end

  always_ff @(posedge clk_i) begin
    compare_index_q <= candidate[5:0];
    if (state_q == AlDrain) begin
      chosen_set_q <= 1'b0;
    end else if (compare_on_q && (!chosen_set_q || float_gt(post_power_i, chosen_power_q))) begin
      chosen_set_q   <= 1'b1;
      chosen_q       <= compare_index_q;
      chosen_power_q <= post_power_i;
      chosen_norm_q  <= post_norm_i;
    end
  end

  // PROFILE READS
  assign pre_re_o     = (state_q == AlScan) && !pre_wait_i;
  assign pre_raddr_o  = index_q;
  assign post_re_o    = (state_q == AlScan) || candidate_on;
  assign post_raddr_o = (state_q == AlScan) ? partner[5:0] : candidate[5:0];

  // SNAPSHOT LOAD
  frame_idx_t       chosen_pos;
  logic             moved;
  logic       [3:0] load_step_q;
  logic             load_valid_q;
  logic       [3:0] load_index_q;
  det_snap_t        snap_q;

  assign chosen_pos  = post_first_i + FrameIdxWidth'(chosen_q);
  assign moved       = chosen_set_q && (chosen_pos != post_peak_i.pos);
  assign corr_addr_o = CorrRamLog2'(chosen_pos - FrameIdxWidth'(4) + FrameIdxWidth'(load_step_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= (state_q == AlLoad) && (load_step_q < 4'(SnapLen));
    end
  end

  always_ff @(posedge clk_i) begin
    logic signed [7:0] entry;
    load_index_q <= load_step_q;
    if (load_valid_q) begin
      entry = $signed({2'b00, chosen_q}) - 8'sd4 + $signed({4'b0000, load_index_q});
      snap_q[load_index_q] <= (entry < 0 || post_valid_i[entry[5:0]]) ? corr_data_i : '0;
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= AlIdle;
      lag_q         <= '0;
      index_q       <= '0;
      refine_step_q <= '0;
      load_step_q   <= '0;
    end else begin
      unique case (state_q)
        AlIdle: begin
          if (start_i) begin
            state_q <= AlScan;
            lag_q   <= -7'(Reach);
            index_q <= '0;
          end
        end
        AlScan: begin
          if (!pre_wait_i) begin
            index_q <= index_q + 1'b1;
            if (index_q == 6'(ProfileLen - 1)) begin
              lag_q <= lag_q + 1'b1;
            end
          end
          if (scan_last) begin
            state_q <= AlDrain;
          end
        end
        AlDrain: begin
          if (acc_done_q && acc_lag_q == 7'(Reach)) begin
            state_q       <= AlRefine;
            refine_step_q <= '0;
          end
        end
        AlRefine: begin
          refine_step_q <= refine_step_q + 1'b1;
          if (refine_step_q == 3'd5) begin
            state_q     <= AlLoad;
            load_step_q <= '0;
          end
        end
        AlLoad: begin
          load_step_q <= load_step_q + 1'b1;
          if (load_step_q == 4'(SnapLen + 1)) begin
            state_q <= AlDone;
          end
        end
        AlDone: begin
          state_q <= AlIdle;
        end
        default: state_q <= AlIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == AlIdle && start_i) begin
      pre_valid_q  <= pre_valid_i;
      pre_top_q    <= pre_top_i;
      pre_offset_q <= pre_offset_i;
    end
  end

  // RESULT
  // Without a better candidate the tracker's own peak stands.
  always_comb begin
    peak_o = post_peak_i;
    snap_o = post_snap_i;
    if (moved) begin
      peak_o.pos   = chosen_pos;
      peak_o.power = chosen_power_q;
      peak_o.norm  = chosen_norm_q;
      snap_o       = snap_q;
    end
  end

  assign busy_o = (state_q != AlIdle);
  assign done_o = (state_q == AlDone);

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == AlIdle)
  else $error("profile alignment started while busy");
`endif

endmodule
