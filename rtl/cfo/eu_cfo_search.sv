// Candidate grid and Fibonacci search that orders the evaluations of one block.
module eu_cfo_search (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  eu_pkg::eu_mode_t                           mode_i,
    input  logic                                       abort_i,
    input  logic                                       cmd_valid_i,
    output logic                                       cmd_ready_o,
    input  eu_pkg::eu_blk_cmd_t                        cmd_i,
    output eu_pkg::eu_blk_cmd_t                        cmd_o,
    input  logic                                       addr_ready_i,
    output logic                                       eval_valid_o,
    input  logic                                       feed_ready_i,
    input  logic                                       spectrum_ready_i,
    output eu_cfo_pkg::eval_t                          eval_o,
    input  logic                                       chan_done_i,
    input  logic                   [              2:0] chan_done_ch_i,
    input  eu_cfo_pkg::chan_stat_t                     chan_stat_i,
    input  logic                                       point_done_i,
    input  eu_cfo_pkg::eval_t                          point_eval_i,
    input  eu_pkg::eu_float_t                          point_energy_i,
    output eu_cfo_pkg::chan_stat_t [eu_pkg::NumCh-1:0] best_stat_o,
    output logic                   [              5:0] grid_best_o,
    output logic                                       drain_o,
    output logic                                       flush_o,
    output logic                                       finishing_o,
    output logic                                       draining_o,
    input  logic                                       finish_ok_i,
    input  logic                                       drain_ok_i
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

  state_e      state_q;
  eu_blk_cmd_t cmd_q;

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

  // SETTINGS FROM THE MODE
  // The mode holds for the whole job and is first needed in the grid, long after the setup
  // wait, so these are registered to keep the mode record off the search arithmetic.
  logic    [5:0] cand_count_q;
  offset_t       step_q;
  logic          refine_on_q;
  logic    [3:0] fib_start;
  logic    [3:0] fib_start_q;
  offset_t       start_stride_q;  // F(fib_start - 3)
  offset_t       start_reach_q;  // F(fib_start - 2)

  // Smallest k from 5 with F(k - 2) >= cfo_step, so the grid best can be x1 of [low, low + F(k)].
  always_comb begin
    fib_start = 4'(NumFib);
    for (int k = NumFib; k >= 5; k--) begin
      if (32'(Fib[k-2]) >= 32'(mode_i.cfo_step)) fib_start = 4'(k);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_count_q   <= 6'd1;
      step_q         <= '0;
      refine_on_q    <= 1'b0;
      fib_start_q    <= 4'(NumFib);
      start_stride_q <= '0;
      start_reach_q  <= '0;
    end else begin
      cand_count_q   <= (mode_i.cfo_count == '0) ? 6'd1 : mode_i.cfo_count;
      step_q         <= offset_t'(mode_i.cfo_step);
      refine_on_q    <= (mode_i.cfo_refine != '0) && (mode_i.cfo_step != '0);
      fib_start_q    <= fib_start;
      start_stride_q <= offset_t'(Fib[fib_start-3]);
      start_reach_q  <= offset_t'(Fib[fib_start-2]);
    end
  end

  // EVALUATION ISSUE
  logic          eval_fire;
  offset_t       issue_offset_q;
  logic    [5:0] cand_q;

  assign eval_valid_o = (state_q == StGrid) || (state_q == StRefIssue) || (state_q == StSpec)
                      || (state_q == StDemod);
  assign eval_o.offset = issue_offset_q;
  assign eval_o.cand = (state_q == StGrid) ? cand_q : CandRefine;
  assign eval_o.ch = ch_q;
  assign eval_o.first_ch = ({1'b0, ch_q} == first_ch);
  assign eval_o.last_ch = last_ch;
  assign eval_o.demod = (state_q == StDemod);
  assign eval_fire = eval_valid_o && feed_ready_i && spectrum_ready_i;

  // POINT RESULTS
  // A speculative point that the search did not take is dead. With one channel it still ends
  // as a point, and that end is dropped.
  logic chan_sum;
  logic point_end;
  logic dead_end;
  logic dead_q;
  logic improves;

  assign chan_sum  = point_done_i && !point_eval_i.demod && (state_q != StDrain);
  assign dead_end  = chan_sum && point_eval_i.last_ch && dead_q;
  assign point_end = chan_sum && point_eval_i.last_ch && !dead_q;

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
  assign sums_next     = point_eval_i.first_ch ? 4'd1 : sums_q + 1'b1;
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

  assign improves = !best_valid_q || (point_energy_i[30:0] < best_energy_q[30:0]);
  assign more = (refine_count_q < mode_i.cfo_refine) && (fib_q >= 4'd6);


  assign left_wins = (f1_q[30:0] <= f2_q[30:0]);
  assign actual = fib_step(left_wins, low_q, x1_q, x2_q, fib_q);
  assign actual_inside = (actual.point >= lower_q) && (actual.point <= upper_q);
  assign start_point = best_offset_q + start_stride_q;
  assign launch_point = (state_q == StRefSetup) ? start_point : actual.point;

  assign predict_left = new_is_x1_q ? (live_partial[30:0] <= g2_q[30:0])
                                    : (g1_q[30:0] <= live_partial[30:0]);
  assign predicted_point = predict_left ? low_q + offset_t'(Fib[fib_q-3])
                                        : x1_q + offset_t'(Fib[fib_q-2]);
  assign predicted_inside = (predicted_point >= lower_q) && (predicted_point <= upper_q);
  assign grid_guess = (!best_valid_q || live_partial[30:0] < best_partial_q[30:0])
                      ? live_offset_q : best_offset_q;

  assign launch = (state_q == StRefSetup && refine_on_q)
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
          partial_q        <= point_energy_i;
          partial_offset_q <= point_eval_i.offset;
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
          best_offset_q  <= point_eval_i.offset;
          best_energy_q  <= point_energy_i;
          best_partial_q <= live_partial;
          if (point_eval_i.cand != CandRefine) begin
            grid_best_q <= point_eval_i.cand;
          end
        end
        if (point_eval_i.cand == CandRefine) begin
          if (new_is_x1_q) begin
            f1_q <= point_energy_i;
            g1_q <= live_partial;
          end else begin
            f2_q <= point_energy_i;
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
            refine_count_q  <= '0;
            spec_q          <= 1'b0;
            dead_q          <= 1'b0;
            ch_q            <= next_channel(cmd_i.chan_mask, 4'hf) [2:0];
            state_q         <= StSetup;
          end
        end
        StSetup: begin
          if (addr_ready_i) begin
            issue_offset_q <= offset_t'(mode_i.cfo_start);
            state_q        <= (cmd_q.chan_mask == '0) ? StFinish : StGrid;
          end
        end
        StGrid: begin
          if (eval_fire && last_ch) begin
            points_issued_q <= points_issued_q + 1'b1;
            cand_q          <= cand_q + 1'b1;
            issue_offset_q  <= issue_offset_q + step_q;
            live_offset_q   <= issue_offset_q;
            if (cand_q == cand_count_q - 1) begin
              state_q <= StGridWait;
            end
          end
        end
        // The first refinement point is issued on a guess of the grid best while the last
        // grid point is still in the engine.
        StGridWait: begin
          if (points_done_q == points_issued_q) begin
            state_q <= StRefSetup;
          end else if (refine_on_q && !spec_q && points_done_q + 1'b1 == points_issued_q
                       && partial_ready) begin
            issue_offset_q <= grid_guess + start_stride_q;
            spec_offset_q  <= grid_guess + start_stride_q;
            state_q        <= StSpec;
          end
        end
        StRefSetup: begin
          refining_q <= 1'b1;
          if (!refine_on_q) begin
            issue_offset_q <= best_offset_q;
            ch_q           <= first_ch[2:0];
            state_q        <= StDemod;
          end else begin
            low_q       <= best_offset_q - start_reach_q;
            x1_q        <= best_offset_q;
            x2_q        <= start_point;
            lower_q     <= best_offset_q - step_q;
            upper_q     <= best_offset_q + step_q;
            f1_q        <= best_energy_q;
            g1_q        <= best_partial_q;
            fib_q       <= fib_start_q;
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
      if (finish_ok_i || drain_ok_i) begin
        state_q <= finish_ok_i ? StIdle : StFlush;
      end
    end
  end

  // PER-CHANNEL STATISTICS OF THE LATEST AND THE BEST POINT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_stat_q  <= '0;
      best_stat_q <= '0;
    end else begin
      if (chan_done_i) begin
        cur_stat_q[chan_done_ch_i] <= chan_stat_i;
      end
      if (point_end && improves) begin
        best_stat_q <= cur_stat_q;
      end
    end
  end

  // OUTPUTS
  assign cmd_ready_o = (state_q == StIdle);
  assign cmd_o       = cmd_q;
  assign best_stat_o = best_stat_q;
  assign grid_best_o = grid_best_q;
  assign drain_o     = (state_q == StDrain) || (state_q == StFlush);
  assign flush_o     = (state_q == StFlush);
  assign finishing_o = (state_q == StFinish);
  assign draining_o  = (state_q == StDrain);

  // ASSERTIONS
  a_one_dead_point :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dead_set && dead_q))
  else $error("eu_cfo_search: a second dead point before the first ended");

  a_one_guess :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(state_q == StSpec && spec_q))
  else $error("eu_cfo_search: a second speculative point issued");

  a_refine_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(state_q == StRefWait && refine_count_q > mode_i.cfo_refine))
  else $error("eu_cfo_search: more refinement points than cfo_refine");

endmodule
