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
    StRefIssue,
    StRefWait,
    StRefStep,
    StSpec,
    StDemod,
    StFinish,
    StDrain,
    StFlush
  } state_e;

  // Bracket after one Fibonacci step and the point it adds.
  typedef struct packed {
    offset_t low;
    offset_t x1;
    offset_t x2;
    offset_t point;
  } step_t;

  function automatic step_t fib_step(logic left, offset_t low, offset_t x1, offset_t x2,
                                     logic [3:0] fib);
    step_t next;
    if (left) begin
      next.low   = low;
      next.x1    = low + offset_t'(Fib[fib-3]);
      next.x2    = x1;
      next.point = next.x1;
    end else begin
      next.low   = x1;
      next.x1    = x2;
      next.x2    = x1 + offset_t'(Fib[fib-2]);
      next.point = next.x2;
    end
    return next;
  endfunction

  function automatic logic [3:0] channel_count(ch_mask_t mask);
    logic [3:0] count;
    count = '0;
    for (int ch = 0; ch < NumCh; ch++) begin
      count += 4'(mask[ch]);
    end
    return count;
  endfunction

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
  logic          refine_on;

  assign cand_count = (mode.cfo_count == '0) ? 6'd1 : mode.cfo_count;
  assign step = offset_t'(mode.cfo_step);
  assign refine_on = (mode.cfo_refine != '0) && (step != '0);

  assign eval_valid = (state_q == StGrid) || (state_q == StRefIssue) || (state_q == StSpec)
                      || (state_q == StDemod);
  assign eval.offset = issue_offset_q;
  assign eval.cand = (state_q == StGrid) ? cand_q : CandRefine;
  assign eval.ch = ch_q;
  assign eval.first_ch = ({1'b0, ch_q} == first_ch);
  assign eval.last_ch = last_ch;
  assign eval.demod = (state_q == StDemod);
  assign eval_fire = eval_valid && feed_ready && spectrum_ready;

  // POINT RESULTS
  // A speculative point that the search did not take is dead. With one channel it still ends
  // as a point, and that end is dropped.
  logic             chan_sum;
  logic             point_end;
  logic             dead_end;
  logic             dead_q;
  logic             chan_done;
  logic       [2:0] chan_done_ch;
  chan_stat_t       chan_stat;
  logic             point_done;
  eval_t            point_eval;
  eu_float_t        point_energy;
  logic             improves;

  assign chan_sum  = point_done && !point_eval.demod && (state_q != StDrain);
  assign dead_end  = chan_sum && point_eval.last_ch && dead_q;
  assign point_end = chan_sum && point_eval.last_ch && !dead_q;

  // PARTIAL SUMS
  // Every point keeps its energy over all but its last two channels. Comparing those sums
  // predicts the next point while the last two transforms of a point are still in the engine.
  logic      [3:0] active_count;
  logic      [3:0] known_q;  // channels in a partial sum, 0 with two channels or fewer
  logic      [3:0] sums_q;
  logic      [3:0] sums_next;
  eu_float_t       partial_q;
  offset_t         partial_offset_q;
  logic            partial_valid_q;
  offset_t         live_offset_q;  // last point issued that the search takes
  logic            partial_ready;
  eu_float_t       live_partial;

  assign active_count  = channel_count(cmd_i.chan_mask);
  assign sums_next     = point_eval.first_ch ? 4'd1 : sums_q + 1'b1;
  assign partial_ready = (known_q == '0) || (partial_valid_q && partial_offset_q == live_offset_q);
  assign live_partial  = (known_q == '0) ? '0 : partial_q;

  // SEARCH STATE
  logic                   best_valid_q;
  offset_t                best_offset_q;
  eu_float_t              best_energy_q;
  eu_float_t              best_partial_q;
  logic       [      5:0] grid_best_q;
  chan_stat_t [NumCh-1:0] cur_stat_q;
  chan_stat_t [NumCh-1:0] best_stat_q;
  logic       [      5:0] points_issued_q;
  logic       [      5:0] points_done_q;
  logic                   refining_q;
  offset_t                low_q;
  offset_t                x1_q;
  offset_t                x2_q;
  offset_t                lower_q;
  offset_t                upper_q;
  eu_float_t              f1_q;
  eu_float_t              f2_q;
  eu_float_t              g1_q;  // partial sums of x1 and x2
  eu_float_t              g2_q;
  logic       [      3:0] refine_count_q;
  logic                   new_is_x1_q;
  logic       [      3:0] fib_q;
  logic       [      3:0] fib_start;
  logic                   more;
  logic                   left_wins;
  step_t                  actual;
  logic                   actual_inside;
  offset_t                start_point;
  offset_t                launch_point;
  logic                   launch;
  logic                   predict_left;
  offset_t                predicted_point;
  logic                   predicted_inside;
  offset_t                grid_guess;
  logic                   spec_q;
  logic                   spec_single_q;
  offset_t                spec_offset_q;
  logic                   spec_hit;
  logic                   dead_set;

  assign improves = !best_valid_q || (point_energy[30:0] < best_energy_q[30:0]);
  assign more = (refine_count_q < mode.cfo_refine) && (fib_q >= 4'd6);

  // Smallest k from 5 with F(k - 2) >= cfo_step, so the grid best can be x1 of [low, low + F(k)].
  always_comb begin
    fib_start = 4'(NumFib);
    for (int k = NumFib; k >= 5; k--) begin
      if (32'(Fib[k-2]) >= 32'(mode.cfo_step)) fib_start = 4'(k);
    end
  end

  assign left_wins = (f1_q[30:0] <= f2_q[30:0]);
  assign actual = fib_step(left_wins, low_q, x1_q, x2_q, fib_q);
  assign actual_inside = (actual.point >= lower_q) && (actual.point <= upper_q);
  assign start_point = best_offset_q + offset_t'(Fib[fib_start-3]);
  assign launch_point = (state_q == StRefSetup) ? start_point : actual.point;

  assign predict_left = new_is_x1_q ? (live_partial[30:0] <= g2_q[30:0])
                                    : (g1_q[30:0] <= live_partial[30:0]);
  assign predicted_point = predict_left ? low_q + offset_t'(Fib[fib_q-3])
                                        : x1_q + offset_t'(Fib[fib_q-2]);
  assign predicted_inside = (predicted_point >= lower_q) && (predicted_point <= upper_q);
  assign grid_guess = (!best_valid_q || live_partial[30:0] < best_partial_q[30:0])
                      ? live_offset_q : best_offset_q;

  assign launch = (state_q == StRefSetup && refine_on)
                  || (state_q == StRefStep && more && actual_inside);
  assign spec_hit = spec_q && (spec_offset_q == launch_point);
  assign dead_set = spec_q && spec_single_q
                    && ((state_q == StRefSetup && !spec_hit) || (state_q == StRefStep && !more)
                        || (state_q == StRefStep && actual_inside && !spec_hit));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StIdle;
      cmd_q            <= '0;
      ch_q             <= '0;
      cand_q           <= '0;
      issue_offset_q   <= '0;
      known_q          <= '0;
      sums_q           <= '0;
      partial_q        <= '0;
      partial_offset_q <= '0;
      partial_valid_q  <= 1'b0;
      live_offset_q    <= '0;
      best_valid_q     <= 1'b0;
      best_offset_q    <= '0;
      best_energy_q    <= '0;
      best_partial_q   <= '0;
      grid_best_q      <= '0;
      points_issued_q  <= '0;
      points_done_q    <= '0;
      refining_q       <= 1'b0;
      low_q            <= '0;
      x1_q             <= '0;
      x2_q             <= '0;
      lower_q          <= '0;
      upper_q          <= '0;
      f1_q             <= '0;
      f2_q             <= '0;
      g1_q             <= '0;
      g2_q             <= '0;
      refine_count_q   <= '0;
      new_is_x1_q      <= 1'b0;
      fib_q            <= 4'd5;
      spec_q           <= 1'b0;
      spec_single_q    <= 1'b0;
      spec_offset_q    <= '0;
      dead_q           <= 1'b0;
    end else begin
      // Partial sums
      if (chan_sum) begin
        sums_q <= sums_next;
        if (sums_next == known_q) begin
          partial_q        <= point_energy;
          partial_offset_q <= point_eval.offset;
          partial_valid_q  <= 1'b1;
        end
      end

      // Point results
      if (dead_end) begin
        dead_q <= 1'b0;
      end
      if (point_end) begin
        points_done_q   <= points_done_q + 1'b1;
        partial_valid_q <= 1'b0;
        if (improves) begin
          best_valid_q   <= 1'b1;
          best_offset_q  <= point_eval.offset;
          best_energy_q  <= point_energy;
          best_partial_q <= live_partial;
          if (point_eval.cand != CandRefine) begin
            grid_best_q <= point_eval.cand;
          end
        end
        if (point_eval.cand == CandRefine) begin
          if (new_is_x1_q) begin
            f1_q <= point_energy;
            g1_q <= live_partial;
          end else begin
            f2_q <= point_energy;
            g2_q <= live_partial;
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
            known_q         <= (active_count > 4'd2) ? active_count - 4'd2 : '0;
            partial_valid_q <= 1'b0;
            best_valid_q    <= 1'b0;
            points_issued_q <= '0;
            points_done_q   <= '0;
            refining_q      <= 1'b0;
            cand_q          <= '0;
            issue_offset_q  <= offset_t'(mode.cfo_start);
            refine_count_q  <= '0;
            spec_q          <= 1'b0;
            dead_q          <= 1'b0;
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
            live_offset_q   <= issue_offset_q;
            if (cand_q == cand_count - 1) begin
              state_q <= StGridWait;
            end
          end
        end
        // The first refinement point is issued on a guess of the grid best while the last
        // grid point is still in the engine.
        StGridWait: begin
          if (points_done_q == points_issued_q) begin
            state_q <= StRefSetup;
          end else if (refine_on && !spec_q && points_done_q + 1'b1 == points_issued_q
                       && partial_ready) begin
            issue_offset_q <= grid_guess + offset_t'(Fib[fib_start-3]);
            spec_offset_q  <= grid_guess + offset_t'(Fib[fib_start-3]);
            state_q        <= StSpec;
          end
        end
        StRefSetup: begin
          refining_q <= 1'b1;
          if (!refine_on) begin
            issue_offset_q <= best_offset_q;
            ch_q           <= first_ch[2:0];
            state_q        <= StDemod;
          end else begin
            low_q       <= best_offset_q - offset_t'(Fib[fib_start-2]);
            x1_q        <= best_offset_q;
            x2_q        <= start_point;
            lower_q     <= best_offset_q - step;
            upper_q     <= best_offset_q + step;
            f1_q        <= best_energy_q;
            g1_q        <= best_partial_q;
            fib_q       <= fib_start;
            new_is_x1_q <= 1'b0;
          end
        end
        StRefIssue: begin
          if (eval_fire && last_ch) begin
            points_issued_q <= points_issued_q + 1'b1;
            refine_count_q  <= refine_count_q + 1'b1;
            live_offset_q   <= issue_offset_q;
            state_q         <= StRefWait;
          end
        end
        StRefWait: begin
          if (points_done_q == points_issued_q) begin
            state_q <= StRefStep;
          end else if (!spec_q && more && partial_ready && predicted_inside) begin
            issue_offset_q <= predicted_point;
            spec_offset_q  <= predicted_point;
            state_q        <= StSpec;
          end
        end
        // A point outside [e* - s, e* + s] is not evaluated and loses every comparison.
        StRefStep: begin
          if (!more) begin
            issue_offset_q <= best_offset_q;
            ch_q           <= first_ch[2:0];
            spec_q         <= 1'b0;
            state_q        <= StDemod;
          end else begin
            low_q       <= actual.low;
            x1_q        <= actual.x1;
            x2_q        <= actual.x2;
            fib_q       <= fib_q - 1'b1;
            new_is_x1_q <= left_wins;
            if (left_wins) begin
              f2_q <= f1_q;
              g2_q <= g1_q;
            end else begin
              f1_q <= f2_q;
              g1_q <= g2_q;
            end
            if (!actual_inside) begin
              if (left_wins) begin
                f1_q <= Unreached;
                g1_q <= Unreached;
              end else begin
                f2_q <= Unreached;
                g2_q <= Unreached;
              end
            end
          end
        end
        StSpec: begin
          if (eval_fire) begin
            spec_q        <= 1'b1;
            spec_single_q <= last_ch;
            state_q       <= refining_q ? StRefWait : StGridWait;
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

      // Launch of an evaluated refinement point
      if (launch) begin
        issue_offset_q <= launch_point;
        spec_q         <= 1'b0;
        if (spec_hit && spec_single_q) begin
          points_issued_q <= points_issued_q + 1'b1;
          refine_count_q  <= refine_count_q + 1'b1;
          live_offset_q   <= launch_point;
          state_q         <= StRefWait;
        end else begin
          if (!spec_hit) begin
            ch_q <= first_ch[2:0];
          end
          state_q <= StRefIssue;
        end
      end
      if (dead_set) begin
        dead_q <= 1'b1;
      end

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
      if (point_end && improves) begin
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

  a_one_dead_point :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dead_set && dead_q))
  else $error("eu_cfo: a second dead point before the first ended");

  a_one_guess :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(state_q == StSpec && spec_q))
  else $error("eu_cfo: a second speculative point issued");

  a_refine_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(state_q == StRefWait && refine_count_q > mode.cfo_refine))
  else $error("eu_cfo: more refinement points than cfo_refine");

  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_valid_o && $past(done_valid_o)))
  else $error("eu_cfo: done reported twice");

endmodule
