// Residual CFO search and demodulation pass of one block.
module eu_cfo #(
    parameter eu_pkg::eu_cfg_t Cfg = eu_pkg::EuCfgDefault,
    parameter type mem_req_t = eu_pkg::eu_mem_req_t,
    parameter type mem_rsp_t = eu_pkg::eu_mem_rsp_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  eu_pkg::eu_job_t      job_i,
    input  logic                 abort_i,
    input  logic                 cmd_valid_i,
    output logic                 cmd_ready_o,
    input  eu_pkg::eu_blk_cmd_t  cmd_i,
    output logic                 done_valid_o,
    output eu_pkg::eu_blk_done_t done_o,
    output eu_pkg::eu_map_req_t  map_req_o,
    input  eu_pkg::eu_map_rsp_t  map_rsp_i,
    output eu_pkg::eu_fft_req_t  fft_req_o,
    input  eu_pkg::eu_fft_rsp_t  fft_rsp_i,
    output mem_req_t             rd_req_o,
    input  mem_rsp_t             rd_rsp_i,
    output mem_req_t             wr_req_o,
    input  mem_rsp_t             wr_rsp_i
);

  import eu_pkg::*;
  import eu_cfo_pkg::*;

  // Fibonacci numbers F(1) to F(15), F(1) = F(2) = 1.
  localparam int unsigned NumFib = 15;
  localparam logic [9:0] Fib[1:NumFib] = '{
      10'd1,
      10'd1,
      10'd2,
      10'd3,
      10'd5,
      10'd8,
      10'd13,
      10'd21,
      10'd34,
      10'd55,
      10'd89,
      10'd144,
      10'd233,
      10'd377,
      10'd610
  };
  localparam eu_pkg::eu_float_t Unreached = '{sign: 1'b0, exp: 8'hff, frac: 23'h7f_ffff};

  typedef enum logic [3:0] {
    StIdle,
    StSetup,
    StGrid,
    StGridWait,
    StRefSetup,
    StRefPoints,
    StRefIssue,
    StRefWait,
    StRefStep,
    StDemod,
    StFinish,
    StDrain,
    StFlush
  } state_e;

  state_e                  state_q;
  eu_blk_cmd_t             cmd_q;
  eu_mode_t                mode;
  logic                    drain;
  logic                    flush;
  logic                    axi_error_q;
  logic                    finish_ok;
  logic                    drain_ok;
  logic                    addr_ready;
  addr_t       [NumCh-1:0] rs_base;
  addr_t       [NumCh-1:0] y_base;
  addr_t       [NumCh-1:0] pilot_base;

  assign mode  = job_i.mode;
  assign drain = (state_q == StDrain) || (state_q == StFlush);
  assign flush = (state_q == StFlush);

  // CHANNEL ORDER
  function automatic logic [3:0] next_channel(ch_mask_t mask, logic [3:0] after);
    logic [3:0] found;
    found = 4'd8;
    for (int ch = NumCh - 1; ch >= 0; ch--) begin
      if (mask[ch] && (ch > 32'(after) || after == 4'hf)) found = 4'(ch);
    end
    return found;
  endfunction

  logic [3:0] first_ch;
  logic [2:0] ch_q;
  logic [3:0] following_ch;
  logic       last_ch;

  assign first_ch     = next_channel(cmd_q.chan_mask, 4'hf);
  assign following_ch = next_channel(cmd_q.chan_mask, {1'b0, ch_q});
  assign last_ch      = (following_ch == 4'd8);

  // EVALUATION ISSUE
  eval_t         eval;
  logic          eval_valid;
  logic          feed_ready;
  logic          spectrum_ready;
  logic          eval_fire;
  offset_t       issue_offset_q;
  logic    [5:0] cand_q;
  logic    [5:0] cand_count;
  offset_t       step;

  assign cand_count   = (mode.cfo_count == '0) ? 6'd1 : mode.cfo_count;
  assign step         = offset_t'(mode.cfo_step);

  assign eval_valid   = (state_q == StGrid) || (state_q == StRefIssue) || (state_q == StDemod);
  assign eval.offset  = issue_offset_q;
  assign eval.cand    = (state_q == StGrid) ? cand_q : CandRefine;
  assign eval.ch      = ch_q;
  assign eval.last_ch = last_ch;
  assign eval.demod   = (state_q == StDemod);
  assign eval_fire    = eval_valid && feed_ready && spectrum_ready;

  // SEARCH STATE
  logic                   best_valid_q;
  offset_t                best_offset_q;
  eu_float_t              best_energy_q;
  logic       [      5:0] grid_best_q;
  chan_stat_t [NumCh-1:0] cur_stat_q;
  chan_stat_t [NumCh-1:0] best_stat_q;
  logic       [      5:0] points_issued_q;
  logic       [      5:0] points_done_q;
  offset_t                low_q;
  offset_t                high_q;
  offset_t                x1_q;
  offset_t                x2_q;
  eu_float_t              f1_q;
  eu_float_t              f2_q;
  logic       [      3:0] refine_count_q;
  logic                   new_is_x1_q;
  logic       [      1:0] first_pair_q;
  logic                   second_pending_q;
  logic       [      3:0] fib_q;
  logic       [      3:0] fib_start;

  logic                   chan_done;
  logic       [      2:0] chan_done_ch;
  chan_stat_t             chan_stat;
  logic                   point_done;
  eval_t                  point_eval;
  eu_float_t              point_energy;
  logic                   improves;
  logic                   left_wins;
  offset_t                step_low;
  offset_t                step_x1;
  offset_t                step_x2;
  offset_t                step_new;

  assign improves  = !best_valid_q || (point_energy[30:0] < best_energy_q[30:0]);
  assign left_wins = (f1_q[30:0] <= f2_q[30:0]);

  // Smallest F(k), k >= 4, that spans the bracket of 2 cfo_step.
  always_comb begin
    fib_start = 4'(NumFib);
    for (int k = NumFib; k >= 4; k--) begin
      if (32'(Fib[k]) >= 32'(mode.cfo_step) * 2) fib_start = 4'(k);
    end
  end

  // One Fibonacci step shrinks the bracket [low, low + F(j)] to F(j - 1).
  always_comb begin
    if (left_wins) begin
      step_low = low_q;
      step_x2  = x1_q;
      step_x1  = low_q + offset_t'(Fib[fib_q-3]);
      step_new = step_x1;
    end else begin
      step_low = x1_q;
      step_x1  = x2_q;
      step_x2  = x1_q + offset_t'(Fib[fib_q-2]);
      step_new = step_x2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StIdle;
      cmd_q            <= '0;
      ch_q             <= '0;
      cand_q           <= '0;
      issue_offset_q   <= '0;
      best_valid_q     <= 1'b0;
      best_offset_q    <= '0;
      best_energy_q    <= '0;
      grid_best_q      <= '0;
      points_issued_q  <= '0;
      points_done_q    <= '0;
      low_q            <= '0;
      high_q           <= '0;
      x1_q             <= '0;
      x2_q             <= '0;
      f1_q             <= '0;
      f2_q             <= '0;
      refine_count_q   <= '0;
      new_is_x1_q      <= 1'b0;
      first_pair_q     <= '0;
      second_pending_q <= 1'b0;
      fib_q            <= 4'd4;
    end else begin
      // Point results
      if (point_done && !point_eval.demod && state_q != StDrain) begin
        points_done_q <= points_done_q + 1'b1;
        if (improves) begin
          best_valid_q  <= 1'b1;
          best_offset_q <= point_eval.offset;
          best_energy_q <= point_energy;
          if (point_eval.cand != CandRefine) begin
            grid_best_q <= point_eval.cand;
          end
        end
        if (point_eval.cand == CandRefine) begin
          if (first_pair_q == 2'd2 || (first_pair_q == 2'd0 && new_is_x1_q)) begin
            f1_q <= point_energy;
          end else begin
            f2_q <= point_energy;
          end
          if (first_pair_q != 2'd0) begin
            first_pair_q <= first_pair_q - 1'b1;
          end
        end
      end

      if (eval_fire) begin
        ch_q <= last_ch ? first_ch[2:0] : following_ch[2:0];
      end

      unique case (state_q)
        StIdle: begin
          if (cmd_valid_i) begin
            cmd_q           <= cmd_i;
            best_valid_q    <= 1'b0;
            points_issued_q <= '0;
            points_done_q   <= '0;
            cand_q          <= '0;
            issue_offset_q  <= offset_t'(mode.cfo_start);
            refine_count_q  <= '0;
            first_pair_q    <= '0;
            ch_q            <= next_channel(cmd_i.chan_mask, 4'hf) [2:0];
            state_q         <= StSetup;
          end
        end
        StSetup: begin
          if (addr_ready) begin
            state_q <= (cmd_q.chan_mask == '0) ? StFinish : StGrid;
          end
        end
        StGrid: begin
          if (eval_fire && last_ch) begin
            points_issued_q <= points_issued_q + 1'b1;
            cand_q          <= cand_q + 1'b1;
            issue_offset_q  <= issue_offset_q + step;
            if (cand_q == cand_count - 1) begin
              state_q <= StGridWait;
            end
          end
        end
        StGridWait: begin
          if (points_done_q == points_issued_q) begin
            low_q   <= best_offset_q - step;
            high_q  <= best_offset_q + step;
            fib_q   <= fib_start;
            state_q <= StRefSetup;
          end
        end
        StRefSetup: begin
          x1_q <= low_q + offset_t'(Fib[fib_q-2]);
          x2_q <= low_q + offset_t'(Fib[fib_q-1]);
          if (mode.cfo_refine == '0 || step == '0) begin
            issue_offset_q <= best_offset_q;
            state_q        <= StDemod;
          end else begin
            issue_offset_q   <= low_q + offset_t'(Fib[fib_q-2]);
            second_pending_q <= (mode.cfo_refine >= 4'd2);
            first_pair_q     <= (mode.cfo_refine >= 4'd2) ? 2'd2 : 2'd0;
            new_is_x1_q      <= 1'b1;
            state_q          <= StRefPoints;
          end
        end
        StRefPoints: begin
          state_q <= StRefIssue;
        end
        StRefIssue: begin
          if (eval_fire && last_ch) begin
            points_issued_q <= points_issued_q + 1'b1;
            refine_count_q  <= refine_count_q + 1'b1;
            if (second_pending_q) begin
              second_pending_q <= 1'b0;
              issue_offset_q   <= x2_q;
            end else begin
              state_q <= StRefWait;
            end
          end
        end
        StRefWait: begin
          if (points_done_q == points_issued_q) begin
            state_q <= StRefStep;
          end
        end
        // A point above the bracket is not evaluated and loses every comparison.
        StRefStep: begin
          if (refine_count_q >= mode.cfo_refine || fib_q < 4'd5) begin
            issue_offset_q <= best_offset_q;
            state_q        <= StDemod;
          end else begin
            low_q          <= step_low;
            fib_q          <= fib_q - 1'b1;
            x1_q           <= step_x1;
            x2_q           <= step_x2;
            new_is_x1_q    <= left_wins;
            issue_offset_q <= step_new;
            if (left_wins) begin
              f2_q <= f1_q;
            end else begin
              f1_q <= f2_q;
            end
            if (step_new > high_q) begin
              if (left_wins) begin
                f1_q <= Unreached;
              end else begin
                f2_q <= Unreached;
              end
            end else begin
              state_q <= StRefIssue;
            end
          end
        end
        StDemod: begin
          if (eval_fire && last_ch) begin
            state_q <= StFinish;
          end
        end
        StFinish: begin
        end
        StDrain: begin
        end
        StFlush: begin
          state_q <= StIdle;
        end
        default: begin
          state_q <= StIdle;
        end
      endcase

      if (abort_i && state_q != StIdle && state_q != StDrain && state_q != StFlush) begin
        state_q <= StDrain;
      end
      if (finish_ok || drain_ok) begin
        state_q <= finish_ok ? StIdle : StFlush;
      end
    end
  end

  // PER-CHANNEL STATISTICS OF THE LATEST AND THE BEST POINT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_stat_q  <= '0;
      best_stat_q <= '0;
    end else begin
      if (chan_done) begin
        cur_stat_q[chan_done_ch] <= chan_stat;
      end
      if (point_done && !point_eval.demod && improves && state_q != StDrain) begin
        best_stat_q <= cur_stat_q;
      end
    end
  end

  // SUB-UNITS

  eu_cfo_addr u_addr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       ((state_q == StIdle) && cmd_valid_i),
      .mode_i        (mode),
      .scratch_base_i(job_i.scratch_base),
      .slot_i        (cmd_q.slot),
      .ready_o       (addr_ready),
      .rs_base_o     (rs_base),
      .y_base_o      (y_base),
      .pilot_base_o  (pilot_base)
  );

  logic                          fft_cmd_valid;
  logic         [           3:0] fft_cmd_log2n;
  logic                          fft_in_valid;
  cplx18_t                       fft_in_data;
  logic                          fft_granted;
  logic                          feed_quiet;
  logic                          spectrum_quiet;
  logic                          writer_quiet;
  logic                          writer_idle;
  logic                          rd_error;
  logic                          wr_error;
  logic                          fft_out_ready;
  logic                          room;
  logic                          y_valid;
  cplx16_t                       y_data;
  logic         [           2:0] y_ch;
  logic                          pilot_valid;
  cplx16_t                       pilot_data;
  logic         [IndexWidth-1:0] pilot_index;
  logic                          pilot_last;
  logic         [           2:0] pilot_ch;
  logic                          info_valid;
  logic                          info_ready;
  logic         [           2:0] info_ch;
  eu_info_cfo_t                  info;
  logic         [           2:0] xforms_q;
  logic                          xform_end;
  logic                          demod_done_q;

  eu_cfo_feed #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_feed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mode_i      (mode),
      .rs_base_i   (rs_base),
      .drain_i     (drain),
      .flush_i     (flush),
      .eval_valid_i(eval_valid && spectrum_ready),
      .eval_ready_o(feed_ready),
      .eval_i      (eval),
      .rd_req_o    (rd_req_o),
      .rd_rsp_i    (rd_rsp_i),
      .cmd_valid_o (fft_cmd_valid),
      .cmd_log2n_o (fft_cmd_log2n),
      .cmd_ready_i (fft_rsp_i.cmd_ready),
      .in_valid_o  (fft_in_valid),
      .in_data_o   (fft_in_data),
      .in_ready_i  (fft_rsp_i.in_ready),
      .granted_o   (fft_granted),
      .rd_error_o  (rd_error),
      .quiet_o     (feed_quiet)
  );

  eu_cfo_spectrum #(
      .Cfg(Cfg)
  ) u_spectrum (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mode_i        (mode),
      .drain_i       (drain),
      .flush_i       (flush),
      .eval_valid_i  (eval_valid && feed_ready),
      .eval_ready_o  (spectrum_ready),
      .eval_i        (eval),
      .best_stat_i   (best_stat_q),
      .cfo_index_i   (8'(grid_best_q)),
      .out_valid_i   (fft_rsp_i.out_valid),
      .out_data_i    (fft_rsp_i.out_data),
      .out_last_i    (fft_rsp_i.out_last),
      .out_exp_i     (fft_rsp_i.out_exp),
      .out_ready_o   (fft_out_ready),
      .map_req_o     (map_req_o),
      .map_rsp_i     (map_rsp_i),
      .room_i        (room),
      .y_valid_o     (y_valid),
      .y_o           (y_data),
      .y_ch_o        (y_ch),
      .pilot_valid_o (pilot_valid),
      .pilot_o       (pilot_data),
      .pilot_index_o (pilot_index),
      .pilot_last_o  (pilot_last),
      .pilot_ch_o    (pilot_ch),
      .info_valid_o  (info_valid),
      .info_ready_i  (info_ready),
      .info_ch_o     (info_ch),
      .info_o        (info),
      .chan_done_o   (chan_done),
      .chan_done_ch_o(chan_done_ch),
      .chan_stat_o   (chan_stat),
      .point_done_o  (point_done),
      .point_eval_o  (point_eval),
      .point_energy_o(point_energy),
      .quiet_o       (spectrum_quiet)
  );

  eu_cfo_writer #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_writer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mode_i        (mode),
      .scratch_base_i(job_i.scratch_base),
      .slot_i        (cmd_q.slot),
      .y_base_i      (y_base),
      .pilot_base_i  (pilot_base),
      .drain_i       (drain),
      .flush_i       (flush),
      .y_valid_i     (y_valid),
      .y_i           (y_data),
      .y_ch_i        (y_ch),
      .pilot_valid_i (pilot_valid),
      .pilot_i       (pilot_data),
      .pilot_index_i (pilot_index),
      .pilot_last_i  (pilot_last),
      .pilot_ch_i    (pilot_ch),
      .info_valid_i  (info_valid),
      .info_ready_o  (info_ready),
      .info_ch_i     (info_ch),
      .info_i        (info),
      .room_o        (room),
      .wr_req_o      (wr_req_o),
      .wr_rsp_i      (wr_rsp_i),
      .wr_error_o    (wr_error),
      .quiet_o       (writer_quiet),
      .idle_o        (writer_idle)
  );

  // FFT CLIENT
  assign fft_req_o.cmd_valid   = fft_cmd_valid;
  assign fft_req_o.cmd_log2n   = fft_cmd_log2n;
  assign fft_req_o.cmd_inverse = 1'b0;
  assign fft_req_o.in_valid    = fft_in_valid;
  assign fft_req_o.in_data     = fft_in_data;
  assign fft_req_o.out_ready   = fft_out_ready;

  assign xform_end             = fft_rsp_i.out_valid && fft_out_ready && fft_rsp_i.out_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xforms_q     <= '0;
      demod_done_q <= 1'b0;
      axi_error_q  <= 1'b0;
    end else begin
      xforms_q <= xforms_q + 3'(fft_granted) - 3'(xform_end);
      if (state_q == StIdle) begin
        demod_done_q <= 1'b0;
        axi_error_q  <= 1'b0;
      end else begin
        if (point_done && point_eval.demod) begin
          demod_done_q <= 1'b1;
        end
        if (rd_error || wr_error) begin
          axi_error_q <= 1'b1;
        end
      end
    end
  end

  // COMPLETION
  logic all_quiet;

  assign all_quiet = feed_quiet && spectrum_quiet && writer_quiet && (xforms_q == '0);
  assign finish_ok = (state_q == StFinish) && !abort_i && all_quiet && writer_idle
                     && (demod_done_q || cmd_q.chan_mask == '0);
  assign drain_ok = (state_q == StDrain) && all_quiet;

  assign cmd_ready_o = (state_q == StIdle);
  assign done_valid_o = finish_ok || drain_ok;
  assign done_o.tag = cmd_q.tag;
  assign done_o.blk = cmd_q.blk;
  assign done_o.slot = cmd_q.slot;
  assign done_o.axi_error = axi_error_q;

  // ASSERTIONS
  a_transforms_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(xforms_q == 3'd7 && fft_granted))
  else $error("eu_cfo: too many transforms in flight");

  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_valid_o && $past(done_valid_o)))
  else $error("eu_cfo: done reported twice");

endmodule
