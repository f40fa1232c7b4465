// Null-bin power, demodulated spectrum and pilot array of the CFO stage.
module eu_cfo_spectrum #(
    parameter eu_pkg::eu_cfg_t Cfg = eu_pkg::EuCfgDefault
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  eu_pkg::eu_mode_t                                    mode_i,
    input  logic                                                drain_i,
    input  logic                                                flush_i,
    input  logic                                                eval_valid_i,
    output logic                                                eval_ready_o,
    input  eu_cfo_pkg::eval_t                                   eval_i,
    input  eu_cfo_pkg::chan_stat_t [         eu_pkg::NumCh-1:0] best_stat_i,
    input  logic                   [                       7:0] cfo_index_i,
    input  logic                                                out_valid_i,
    input  eu_pkg::cplx18_t                                     out_data_i,
    input  logic                                                out_last_i,
    input  logic signed            [                       6:0] out_exp_i,
    output logic                                                out_ready_o,
    output eu_pkg::eu_map_req_t                                 map_req_o,
    input  eu_pkg::eu_map_rsp_t                                 map_rsp_i,
    input  logic                                                room_i,
    output logic                                                y_valid_o,
    output eu_pkg::cplx16_t                                     y_o,
    output logic                   [                       2:0] y_ch_o,
    output logic                                                pilot_valid_o,
    output eu_pkg::cplx16_t                                     pilot_o,
    output logic                   [eu_cfo_pkg::IndexWidth-1:0] pilot_index_o,
    output logic                                                pilot_last_o,    // last of a run
    output logic                   [                       2:0] pilot_ch_o,
    output logic                                                info_valid_o,
    input  logic                                                info_ready_i,
    output logic                   [                       2:0] info_ch_o,
    output eu_pkg::eu_info_cfo_t                                info_o,
    output logic                                                chan_done_o,
    output logic                   [                       2:0] chan_done_ch_o,
    output eu_cfo_pkg::chan_stat_t                              chan_stat_o,
    output logic                                                point_done_o,
    output eu_cfo_pkg::eval_t                                   point_eval_o,
    output eu_pkg::eu_float_t                                   point_energy_o,
    output logic                                                quiet_o
);

  import eu_pkg::*;
  import eu_cfo_pkg::*;

  localparam int unsigned LowWidth = 36;
  localparam int unsigned HighWidth = PowerWidth - LowWidth;
  localparam logic [16:0] InvSqrt2 = 17'd46341;  // 1/sqrt(2) in 0.16

  typedef logic [IndexWidth-1:0] index_t;

  // Normalizing shift that puts the largest component just under 2^15.
  function automatic logic signed [4:0] y_shift(logic [MaxWidth-1:0] max_mag);
    logic signed [4:0] shift;
    shift = 5'sd0;
    for (int i = 0; i < MaxWidth; i++) begin
      if (max_mag[i]) shift = 5'(i - 14);
    end
    return shift;
  endfunction

  function automatic logic signed [15:0] sat16(logic signed [35:0] value);
    if (value > 36'sd32767) return 16'sd32767;
    if (value < -36'sd32767) return -16'sd32767;
    return value[15:0];
  endfunction

  function automatic logic signed [15:0] scale_y(logic signed [17:0] value,
                                                 logic signed [4:0] shift);
    logic signed [35:0] wide;
    wide = 36'(value);
    if (shift < 0) begin
      wide = wide <<< (-shift);
    end else if (shift > 0) begin
      wide = (wide + (36'sd1 <<< (shift - 1))) >>> shift;
    end
    return sat16(wide);
  endfunction

  // MODE
  // The comb is signed, so in bin order it comes as two runs: pilots from the
  // first one at or above DC up to P - 1, then pilots 0 up to that one from
  // bin k0 + N. Either run can be empty.
  index_t                pilot_step;
  index_t                pilot_count;
  logic   [IndexWidth:0] k0_wide;
  logic   [IndexWidth:0] split_wide;
  index_t                comb_split_q;  // first pilot at or above DC, clipped to P
  index_t                comb_first_q;  // its bin
  index_t                comb_wrap_q;  // bin of pilot 0 when k0 < 0

  assign pilot_step = index_t'(1) << mode_i.pilot_dp_log2;
  assign pilot_count = index_t'(mode_i.pilot_count);
  assign k0_wide = (IndexWidth + 1)'(mode_i.pilot_k0);
  assign split_wide  = k0_wide[IndexWidth]
                     ? (-k0_wide + (IndexWidth + 1)'(pilot_step) - 1'b1) >> mode_i.pilot_dp_log2
                     : '0;

  // The mode is held for the whole job, so these may lag it by two cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comb_split_q <= '0;
      comb_first_q <= '0;
      comb_wrap_q  <= '0;
    end else begin
      comb_split_q <= (split_wide > (IndexWidth + 1)'(pilot_count)) ? pilot_count
                                                                   : index_t'(split_wide);
      comb_first_q <= index_t'(mode_i.pilot_k0) + (comb_split_q << mode_i.pilot_dp_log2);
      comb_wrap_q <= index_t'(mode_i.pilot_k0) + (index_t'(1) << mode_i.n_log2);
    end
  end

  // EVALUATIONS IN RESULT ORDER
  logic   eval_full;
  logic   eval_empty;
  eval_t  eval_head;
  logic   fsm_busy;
  index_t bin_q;
  logic   out_fire;

  eu_fifo #(
      .Width($bits(eval_t)),
      .Depth(8)
  ) u_eval_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (eval_valid_i && !eval_full),
      .data_i (eval_i),
      .full_o (eval_full),
      .pop_i  (out_fire && out_last_i && !eval_empty),
      .data_o (eval_head),
      .empty_o(eval_empty),
      .count_o()
  );

  assign eval_ready_o = !eval_full;

  // The first and the last bin wait while eu_cfo_noise converts the transform before.
  always_comb begin
    if (drain_i) begin
      out_ready_o = 1'b1;
    end else begin
      out_ready_o = !(fsm_busy && (bin_q == '0 || bin_q == (index_t'(1) << mode_i.n_log2) - 1'b1))
                    && !eval_empty && (!eval_head.demod || room_i);
    end
  end

  assign out_fire = out_valid_i && out_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_q <= '0;
    end else if (flush_i) begin
      bin_q <= '0;
    end else if (out_fire) begin
      bin_q <= out_last_i ? '0 : bin_q + 1'b1;
    end
  end

  // MAP LOOKUP
  // The request leaves from flops and the entry is registered on arrival, because the map
  // RAM of eu_regs drives its answer through a word select. The entry of a bin is therefore
  // seen three cycles after the bin is taken, and the bin waits two cycles to meet it.
  eu_map_req_t map_req_q;
  eu_map_rsp_t map_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_req_q <= '0;
      map_rsp_q <= '0;
    end else begin
      map_req_q.valid <= out_fire && !drain_i;
      map_req_q.bank  <= mode_i.map_bank;
      map_req_q.index <= 13'(bin_q);
      map_rsp_q       <= map_rsp_i;
    end
  end

  assign map_req_o = map_req_q;

  // STAGE 0: WAIT FOR THE MAP ENTRY
  typedef struct packed {
    cplx18_t           data;
    index_t            bin;
    logic              last;
    logic signed [6:0] exp;
    logic signed [4:0] shift;
    eval_t             eval;
  } bin_t;

  logic [1:0] wait_valid_q;
  bin_t [1:0] wait_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= '0;
    end else begin
      wait_valid_q[0] <= out_fire && !drain_i && !flush_i;
      wait_valid_q[1] <= wait_valid_q[0] && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wait_bin_q[0] <= '{
        data: out_data_i,
        bin: bin_q,
        last: out_last_i,
        exp: out_exp_i,
        shift: y_shift(best_stat_i[eval_head.ch].max_mag),
        eval: eval_head
    };
    wait_bin_q[1] <= wait_bin_q[0];
  end

  // STAGE 1: BIN AND MAP ENTRY
  logic              s1_valid_q;
  cplx18_t           s1_data_q;
  index_t            s1_bin_q;
  logic              s1_last_q;
  logic signed [6:0] s1_exp_q;
  logic signed [4:0] s1_shift_q;
  eval_t             s1_eval_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= wait_valid_q[1] && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_data_q  <= wait_bin_q[1].data;
    s1_bin_q   <= wait_bin_q[1].bin;
    s1_last_q  <= wait_bin_q[1].last;
    s1_exp_q   <= wait_bin_q[1].exp;
    s1_shift_q <= wait_bin_q[1].shift;
    s1_eval_q  <= wait_bin_q[1].eval;
  end

  // COMB TRACKING
  index_t comb_next_q;
  index_t comb_index_q;
  logic   comb_wrap_run_q;
  index_t comb_next;
  index_t comb_index;
  logic   comb_wrap_run;
  index_t comb_limit;
  logic   on_comb;
  logic   run_last;
  logic   is_null;
  logic   is_pilot;

  always_comb begin
    if (s1_bin_q != '0) begin
      comb_next     = comb_next_q;
      comb_index    = comb_index_q;
      comb_wrap_run = comb_wrap_run_q;
    end else if (comb_split_q < pilot_count) begin
      comb_next     = comb_first_q;
      comb_index    = comb_split_q;
      comb_wrap_run = 1'b0;
    end else begin
      comb_next     = comb_wrap_q;
      comb_index    = '0;
      comb_wrap_run = 1'b1;
    end
  end

  assign comb_limit = comb_wrap_run ? comb_split_q : pilot_count;
  assign on_comb    = (s1_bin_q == comb_next) && (comb_index < comb_limit);
  assign run_last   = on_comb && (comb_index == comb_limit - 1'b1);
  assign is_null    = (map_rsp_q.entry.kind == MapNull);
  assign is_pilot   = (map_rsp_q.entry.kind == MapPilot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comb_next_q     <= '0;
      comb_index_q    <= '0;
      comb_wrap_run_q <= 1'b0;
    end else if (s1_valid_q) begin
      comb_next_q     <= comb_next;
      comb_index_q    <= comb_index;
      comb_wrap_run_q <= comb_wrap_run;
      if (run_last && !comb_wrap_run) begin
        comb_next_q     <= comb_wrap_q;
        comb_index_q    <= '0;
        comb_wrap_run_q <= 1'b1;
      end else if (on_comb) begin
        comb_next_q  <= comb_next + pilot_step;
        comb_index_q <= comb_index + 1'b1;
      end
    end
  end

  logic signed [4:0] shift;
  assign shift = s1_shift_q;

  // STAGE 2: SQUARES AND SCALED BIN
  logic                       s2_valid_q;
  logic                       s2_null_q;
  logic                       s2_comb_q;
  logic                       s2_pilot_last_q;
  index_t                     s2_pilot_index_q;
  logic                       s2_mismatch_q;
  logic        [         1:0] s2_symbol_q;
  logic        [        35:0] s2_square_re_q;
  logic        [        35:0] s2_square_im_q;
  logic        [MaxWidth-1:0] s2_mag_q;
  cplx16_t                    s2_y_q;
  index_t                     s2_bin_q;
  logic                       s2_last_q;
  logic signed [         6:0] s2_exp_q;
  logic signed [         4:0] s2_shift_q;
  eval_t                      s2_eval_q;
  logic        [MaxWidth-1:0] abs_re;
  logic        [MaxWidth-1:0] abs_im;

  assign abs_re = s1_data_q.re[17] ? MaxWidth'(-s1_data_q.re) : MaxWidth'(s1_data_q.re);
  assign abs_im = s1_data_q.im[17] ? MaxWidth'(-s1_data_q.im) : MaxWidth'(s1_data_q.im);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_null_q        <= is_null;
    s2_comb_q        <= on_comb;
    s2_pilot_last_q  <= run_last;
    s2_pilot_index_q <= comb_index;
    s2_mismatch_q    <= is_pilot != on_comb;
    s2_symbol_q      <= map_rsp_q.entry.symbol;
    s2_square_re_q   <= 36'($signed(36'(s1_data_q.re)) * $signed(36'(s1_data_q.re)));
    s2_square_im_q   <= 36'($signed(36'(s1_data_q.im)) * $signed(36'(s1_data_q.im)));
    s2_mag_q         <= (abs_re > abs_im) ? abs_re : abs_im;
    s2_y_q.re        <= scale_y(s1_data_q.re, shift);
    s2_y_q.im        <= scale_y(s1_data_q.im, shift);
    s2_bin_q         <= s1_bin_q;
    s2_last_q        <= s1_last_q;
    s2_exp_q         <= s1_exp_q;
    s2_shift_q       <= shift;
    s2_eval_q        <= s1_eval_q;
  end

  assign y_valid_o = s2_valid_q && s2_eval_q.demod && !drain_i;
  assign y_o       = s2_y_q;
  assign y_ch_o    = s2_eval_q.ch;

  // STAGE 3: POWER AND PILOT DEROTATION
  // Y conj(s) sqrt(2) is exact here, and the 1/sqrt(2) follows in stage 4.
  logic                       s3_valid_q;
  logic                       s3_null_q;
  logic                       s3_first_q;
  logic                       s3_last_q;
  logic                       s3_comb_q;
  logic                       s3_pilot_last_q;
  index_t                     s3_pilot_index_q;
  logic                       s3_mismatch_q;
  logic        [LowWidth-1:0] s3_power_q;
  logic        [MaxWidth-1:0] s3_mag_q;
  logic signed [        16:0] s3_u_q;
  logic signed [        16:0] s3_w_q;
  logic signed [         6:0] s3_exp_q;
  logic signed [         4:0] s3_shift_q;
  eval_t                      s3_eval_q;
  logic signed [        16:0] y_re;
  logic signed [        16:0] y_im;

  assign y_re = 17'(s2_y_q.re);
  assign y_im = 17'(s2_y_q.im);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_null_q        <= s2_null_q;
    s3_first_q       <= (s2_bin_q == '0);
    s3_last_q        <= s2_last_q;
    s3_comb_q        <= s2_comb_q;
    s3_pilot_last_q  <= s2_pilot_last_q;
    s3_pilot_index_q <= s2_pilot_index_q;
    s3_mismatch_q    <= s2_mismatch_q;
    s3_power_q       <= s2_square_re_q + s2_square_im_q;
    s3_mag_q         <= s2_mag_q;
    s3_u_q           <= (s2_symbol_q[0] ? y_re : -y_re) + (s2_symbol_q[1] ? y_im : -y_im);
    s3_w_q           <= (s2_symbol_q[0] ? y_im : -y_im) - (s2_symbol_q[1] ? y_re : -y_re);
    s3_exp_q         <= s2_exp_q;
    s3_shift_q       <= s2_shift_q;
    s3_eval_q        <= s2_eval_q;
  end

  // Null power sum, split at bit 36 with the carry added a cycle later.
  logic [  LowWidth-1:0] acc_low_q;
  logic                  acc_carry_q;
  logic [ HighWidth-1:0] acc_high_q;
  logic [    LowWidth:0] acc_sum;
  logic [CountWidth-1:0] null_count_q;
  logic [  MaxWidth-1:0] max_q;
  logic                  mismatch_q;
  logic [  LowWidth-1:0] power_term;

  assign power_term = s3_null_q ? s3_power_q : '0;
  assign acc_sum    = (LowWidth + 1)'(s3_first_q ? '0 : acc_low_q) + (LowWidth + 1)'(power_term);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_low_q    <= '0;
      acc_carry_q  <= 1'b0;
      acc_high_q   <= '0;
      null_count_q <= '0;
      max_q        <= '0;
      mismatch_q   <= 1'b0;
    end else if (s3_valid_q) begin
      acc_low_q    <= acc_sum[LowWidth-1:0];
      acc_carry_q  <= acc_sum[LowWidth];
      acc_high_q   <= s3_first_q ? '0 : acc_high_q + HighWidth'(acc_carry_q);
      null_count_q <= (s3_first_q ? '0 : null_count_q) + CountWidth'(s3_null_q);
      max_q        <= (!s3_first_q && max_q > s3_mag_q) ? max_q : s3_mag_q;
      mismatch_q   <= (s3_first_q ? 1'b0 : mismatch_q) | s3_mismatch_q;
    end else begin
      acc_high_q  <= acc_high_q + HighWidth'(acc_carry_q);
      acc_carry_q <= 1'b0;
    end
  end

  // STAGE 4: PILOT SCALE AND TRANSFORM END
  logic               s4_valid_q;
  logic               s4_last_q;
  logic               s4_pilot_q;
  logic               s4_pilot_last_q;
  index_t             s4_pilot_index_q;
  logic signed [34:0] s4_u_q;
  logic signed [34:0] s4_w_q;
  logic signed [ 6:0] s4_exp_q;
  logic signed [ 4:0] s4_shift_q;
  eval_t              s4_eval_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_last_q        <= s3_last_q;
    s4_pilot_q       <= s3_comb_q;
    s4_pilot_last_q  <= s3_pilot_last_q;
    s4_pilot_index_q <= s3_pilot_index_q;
    s4_u_q           <= s3_u_q * $signed({1'b0, InvSqrt2});
    s4_w_q           <= s3_w_q * $signed({1'b0, InvSqrt2});
    s4_exp_q         <= s3_exp_q;
    s4_shift_q       <= s3_shift_q;
    s4_eval_q        <= s3_eval_q;
  end

  assign pilot_valid_o = s4_valid_q && s4_pilot_q && s4_eval_q.demod && !drain_i;
  assign pilot_o.re    = sat16(36'((s4_u_q + 35'sd32768) >>> 16));
  assign pilot_o.im    = sat16(36'((s4_w_q + 35'sd32768) >>> 16));
  assign pilot_index_o = s4_pilot_index_q;
  assign pilot_last_o  = s4_pilot_last_q;
  assign pilot_ch_o    = s4_eval_q.ch;

  // TRANSFORM END
  // eu_cfo_noise holds one transform until the writer takes its info word, which can take any
  // time. A last bin taken while it is idle ends its transform six cycles later, and no other
  // end can come in between at N >= 128, so every end finds the holding registers free.
  logic transform_end;
  logic noise_quiet;

  assign transform_end = s4_valid_q && s4_last_q;

  eu_cfo_noise #(
      .Cfg(Cfg)
  ) u_noise (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .drain_i       (drain_i),
      .flush_i       (flush_i),
      .end_i         (transform_end),
      .power_i       ({acc_high_q + HighWidth'(acc_carry_q), acc_low_q}),
      .count_i       (null_count_q),
      .exp_i         (s4_exp_q),
      .shift_i       (s4_shift_q),
      .mismatch_i    (mismatch_q),
      .eval_i        (s4_eval_q),
      .cfo_index_i   (cfo_index_i),
      .busy_o        (fsm_busy),
      .quiet_o       (noise_quiet),
      .info_valid_o  (info_valid_o),
      .info_ready_i  (info_ready_i),
      .info_ch_o     (info_ch_o),
      .info_o        (info_o),
      .point_done_o  (point_done_o),
      .point_eval_o  (point_eval_o),
      .point_energy_o(point_energy_o)
  );

  // OUTPUTS
  assign chan_done_o = transform_end && !fsm_busy && !drain_i;
  assign chan_done_ch_o = s4_eval_q.ch;
  assign chan_stat_o = '{max_mag: max_q, exp: s4_exp_q};

  assign quiet_o = noise_quiet && (wait_valid_q == '0) && !s1_valid_q && !s2_valid_q
                   && !s3_valid_q && !s4_valid_q;

  // ASSERTIONS
  a_result_has_eval :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(out_fire && !drain_i && eval_empty))
  else $error("eu_cfo_spectrum: result without an evaluation");

  a_map_entry_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s1_valid_q && !map_rsp_q.valid))
  else $error("eu_cfo_spectrum: map entry missing when its bin reaches stage 1");

  a_last_bin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(out_fire && !drain_i && out_last_i != (bin_q == (index_t'(1) << mode_i.n_log2) - 1'b1)))
  else $error("eu_cfo_spectrum: transform length differs from the mode");

  a_pilot_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pilot_valid_o && s4_pilot_index_q >= pilot_count))
  else $error("eu_cfo_spectrum: pilot index past the comb");

  a_demod_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(transform_end && !drain_i && s4_eval_q.demod && max_q != best_stat_i[s4_eval_q.ch].max_mag))
  else $error("eu_cfo_spectrum: demodulation transform differs from the chosen evaluation");

endmodule
