// Sequence of the refinement pass: settings, span requests, correlation commands and times.
module eu_dr_seq
  import eu_pkg::*;
#(
    parameter  eu_cfg_t     Cfg        = EuCfgDefault,
    parameter  type         span_t     = eu_rs_span_t,
    parameter  type         rsp_t      = eu_refine_rsp_t,
    parameter  type         cmd_t      = eu_dr_pkg::eu_dr_xcorr_cmd_t,
    localparam int unsigned IndexWidth = $clog2(2 * Cfg.RefineWinMax + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // pass control
    input  eu_job_t                      job_i,
    input  logic                         start_valid_i,
    output logic                         start_ready_o,
    input  logic                         abort_i,
    output logic                         rsp_valid_o,
    output rsp_t                         rsp_o,
    output logic                         busy_o,
    // span requests
    output logic                         span_valid_o,
    input  logic                         span_ready_i,
    output span_t                        span_o,
    input  logic                         span_done_i,
    input  logic                         span_error_i,
    // settings of the current span
    output logic                         post_o,
    output logic        [          12:0] len_o,
    output logic                         bank_o,
    output ch_mask_t                     chan_mask_o,
    output logic        [          11:0] win_o,
    output logic                         abort_o,         // abort taken
    output logic                         stop_o,          // abort or error taken
    // correlation by transforms
    output logic                         xcorr_valid_o,
    input  logic                         xcorr_ready_i,
    output cmd_t                         xcorr_cmd_o,
    output logic                         span_written_o,  // span complete in scratch
    output logic                         xcorr_open_o,    // command taken and not yet done
    input  logic                         xcorr_done_i,
    input  logic                         xcorr_error_i,
    // peak search
    input  logic                         profile_idle_i,
    output logic                         search_o,
    input  logic                         search_done_i,
    input  logic                         found_i,
    input  logic        [IndexWidth-1:0] peak_pre_i,
    input  logic        [IndexWidth-1:0] peak_post_i,
    // snapshot and fine timing
    output logic                         snap_o,          // span request is a snapshot
    output logic                         snap_start_o,
    output logic                         snap_run_o,
    output logic                         drain_o,
    input  logic                         snap_busy_i,
    output logic                         fine_start_o,
    input  logic                         fine_done_i,
    input  logic signed [          10:0] fine_offset_i
);

  localparam int unsigned SnapLen = 9;
  localparam int unsigned PosWidth = FrameIdxWidth + PhaseFracWidth;
  localparam int unsigned HalfWidth = PosWidth / 2;
  localparam int unsigned MulWidth = IndexWidth + TimeFracWidth + 1;
  localparam int unsigned BoundWidth = 17;
  localparam int unsigned ShiftWidth = IndexWidth + 10;
  localparam logic [BoundWidth-1:0] RefineCoarseError = BoundWidth'(32);

  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [IndexWidth-1:0] index_t;

  typedef enum logic [3:0] {
    StIdle,
    StSetup,
    StXcorrReq,
    StSpanReq,
    StSpanRun,
    StSearch,
    StSearchWait,
    StSnapSetup,
    StChunkReq,
    StChunkRun,
    StFine,
    StConvert,
    StRespond,
    StDrain
  } state_e;

  // PASS SETTINGS
  state_e state_q;
  logic post_q;  // working on the postamble span
  logic snap_q;  // span request is a fine-timing snapshot
  time_t [1:0] t_coarse_q;
  logic [35:0] ratio_q;
  logic signed [31:0] cd_step_q;
  ch_mask_t chan_mask_q;
  logic [1:0][12:0] len_q;
  logic [1:0] bank_q;
  logic [11:0] win_q;
  logic [1:0][3:0] nf_log2_q;
  addr_t scratch_base_q;
  logic [31:0] stride_q;
  logic [31:0] spec_offset_q;
  addr_t span_base_q;
  addr_t spec_base_q;
  pos_t [1:0] span_start_q;
  pos_t chunk_start_q;
  logic [3:0] step_q;  // sub-step inside a state
  logic abort_q;
  logic error_q;
  logic span_open_q;  // span taken and not yet done
  logic span_written_q;  // scratch span complete for the correlation
  logic xcorr_open_q;  // correlation command taken and not yet done
  refine_status_e status_q;
  logic signed [10:0] fine_q[2];
  index_t [1:0] peak_q;
  logic [BoundWidth-1:0] bound_q;  // OSR Lg plus the coarse error, lags
  logic signed [ShiftWidth-1:0] shift_q;  // refined minus coarse interval, 1/256 lag
  logic [ShiftWidth-1:0] shift_size_q;

  // POSITION MULTIPLIER
  // One 36 x 21 product, two cycles deep, serves every position sum of the pass.
  logic [MulWidth-1:0] mul_b_q;
  logic [36+MulWidth-1:0] product;

  eu_umul #(
      .AWidth    (36),
      .BWidth    (MulWidth),
      .ChunkWidth(11)
  ) u_mul (
      .clk_i    (clk_i),
      .a_i      (ratio_q),
      .b_i      (mul_b_q),
      .product_o(product)
  );

  // CORRELATION COMMAND
  always_comb begin
    xcorr_cmd_o             = '0;
    xcorr_cmd_o.post        = post_q;
    xcorr_cmd_o.bank        = bank_q[post_q];
    xcorr_cmd_o.len         = len_q[post_q];
    xcorr_cmd_o.win         = win_q;
    xcorr_cmd_o.nf_log2     = nf_log2_q[post_q];
    xcorr_cmd_o.chan_mask   = chan_mask_q;
    xcorr_cmd_o.span_base   = span_base_q;
    xcorr_cmd_o.span_stride = stride_q;
    xcorr_cmd_o.spec_base   = spec_base_q;
  end

  assign xcorr_valid_o  = state_q == StXcorrReq && !abort_q && !abort_i;

  // SETTINGS OUT
  assign post_o         = post_q;
  assign len_o          = len_q[post_q];
  assign bank_o         = bank_q[post_q];
  assign chan_mask_o    = chan_mask_q;
  assign win_o          = win_q;
  assign abort_o        = abort_q;
  assign stop_o         = abort_q || error_q;
  assign span_written_o = span_written_q;
  assign xcorr_open_o   = xcorr_open_q;
  assign search_o       = state_q == StSearch && profile_idle_i;
  assign snap_o         = snap_q;
  assign snap_run_o     = state_q == StChunkRun;
  assign drain_o        = state_q == StDrain;

  // SPAN REQUEST
  // A profile span goes whole to scratch, a snapshot span streams its points to the lanes.
  logic  span_fire;
  logic  xcorr_fire;
  logic  span_valid_q;
  logic  span_offer;
  span_t span_q;
  span_t span_next;

  assign span_fire  = span_valid_o && span_ready_i;
  assign xcorr_fire = xcorr_valid_o && xcorr_ready_i;

  always_comb begin
    span_next = '0;
    span_next.start = snap_q ? chunk_start_q : span_start_q[post_q];
    span_next.step = ratio_q;
    span_next.count      = snap_q ? 16'(len_q[post_q]) + 16'(SnapLen - 1)
                               : 16'(len_q[post_q]) + 16'({win_q, 1'b0});
    span_next.cd_step_in = cd_step_q;
    span_next.rot_origin = span_start_q[post_q][PosWidth-1:PhaseFracWidth];
    span_next.chan_mask = chan_mask_q;
    span_next.to_scratch = !snap_q;
    span_next.base = span_base_q;
    span_next.stride = stride_q;
  end

  // The request is offered one cycle after the state decode. An abort therefore withdraws it a
  // cycle late, and a span taken in that cycle is drained like any open span.
  assign span_offer = (state_q == StSpanReq || state_q == StChunkReq) && !abort_q && !abort_i
                      && step_q == '0 && !span_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_valid_q <= 1'b0;
    end else begin
      span_valid_q <= span_offer;
    end
  end

  always_ff @(posedge clk_i) begin
    span_q <= span_next;
  end

  assign span_valid_o = span_valid_q;
  assign span_o       = span_q;
  assign snap_start_o = span_fire && snap_q;

  // CONTROL
  logic signed [IndexWidth:0] lag_gap;
  logic signed [ShiftWidth-1:0] shift;
  logic shift_beyond;
  logic [HalfWidth:0] low_sum_q;
  logic [PosWidth+7:0] total;  // refined time with 40 fractional bits

  assign total = {
    span_start_q[post_q][PosWidth-1:HalfWidth-8] + (PosWidth - HalfWidth + 8)'(product >> HalfWidth)
        + (PosWidth - HalfWidth + 8)'(low_sum_q[HalfWidth]),
    low_sum_q[HalfWidth-1:0]
  };

  assign lag_gap = $signed({1'b0, peak_q[1]}) - $signed({1'b0, peak_q[0]});
  assign shift = (ShiftWidth'(lag_gap) <<< 8) + ShiftWidth'(fine_q[1]) - ShiftWidth'(fine_q[0]);
  assign shift_beyond = (BoundWidth + 8)'(shift_size_q) > {bound_q, 8'd0};
  assign start_ready_o = state_q == StIdle && rst_ni;

  // BUSY FLOP
  // Busy is set from the next state, so it rises and falls in the same cycles as the state
  // decode would and port A never changes owner a cycle late.
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (state_q == StIdle) begin
      busy_q <= start_valid_i;
    end else begin
      busy_q <= state_q != StRespond;
    end
  end

  assign busy_o = busy_q;
  assign fine_start_o = state_q == StFine && step_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      post_q         <= 1'b0;
      snap_q         <= 1'b0;
      t_coarse_q     <= '0;
      ratio_q        <= '0;
      cd_step_q      <= '0;
      chan_mask_q    <= '0;
      len_q          <= '0;
      bank_q         <= '0;
      win_q          <= '0;
      nf_log2_q      <= '0;
      scratch_base_q <= '0;
      stride_q       <= '0;
      spec_offset_q  <= '0;
      span_base_q    <= '0;
      spec_base_q    <= '0;
      span_start_q   <= '0;
      chunk_start_q  <= '0;
      step_q         <= '0;
      abort_q        <= 1'b0;
      error_q        <= 1'b0;
      span_open_q    <= 1'b0;
      span_written_q <= 1'b0;
      xcorr_open_q   <= 1'b0;
      status_q       <= RefineOk;
      fine_q[0]      <= '0;
      fine_q[1]      <= '0;
      peak_q         <= '0;
      bound_q        <= '0;
      shift_q        <= '0;
      shift_size_q   <= '0;
      mul_b_q        <= '0;
      low_sum_q      <= '0;
      rsp_valid_o    <= 1'b0;
      rsp_o          <= '0;
    end else begin
      rsp_valid_o <= 1'b0;

      if (span_fire) begin
        span_open_q <= 1'b1;
      end else if (span_done_i) begin
        span_open_q <= 1'b0;
      end
      if (span_fire || xcorr_fire) begin
        span_written_q <= 1'b0;
      end else if (span_done_i && !span_error_i && !snap_q) begin
        span_written_q <= 1'b1;
      end
      if (xcorr_fire) begin
        xcorr_open_q <= 1'b1;
      end else if (xcorr_done_i) begin
        xcorr_open_q <= 1'b0;
      end
      if (state_q != StIdle
          && ((span_done_i && span_error_i) || (xcorr_done_i && xcorr_error_i))) begin
        error_q <= 1'b1;
      end
      if (abort_i && state_q != StIdle) begin
        abort_q <= 1'b1;
      end

      case (state_q)
        StIdle: begin
          abort_q        <= 1'b0;
          error_q        <= 1'b0;
          span_written_q <= 1'b0;
          if (start_valid_i) begin
            t_coarse_q <= {job_i.t_post, job_i.t_pre};
            ratio_q <= job_i.ratio;
            cd_step_q <= job_i.cd_step_in;
            chan_mask_q <= job_i.chan_mask;
            len_q <= {job_i.mode.post_len, job_i.mode.pre_len};
            bank_q <= {job_i.mode.post_bank, job_i.mode.pre_bank};
            win_q       <= (job_i.mode.refine_win > 12'(Cfg.RefineWinMax)) ?
                12'(Cfg.RefineWinMax) : job_i.mode.refine_win;
            scratch_base_q <= job_i.scratch_base;
            stride_q <= eu_refine_span_stride(job_i.mode);
            bound_q <= (BoundWidth'(job_i.mode.lg) << job_i.mode.osr_log2) + RefineCoarseError;
            post_q <= 1'b0;
            snap_q <= 1'b0;
            step_q <= '0;
            status_q <= RefineOk;
            state_q <= StSetup;
          end
        end

        // Span start t - W_r (1 + a) of both ends, and the scratch arrays. The spectrum offset
        // is the package's from the registered stride, to keep the adds apart.
        StSetup: begin
          step_q <= step_q + 1'b1;
          case (step_q)
            4'd0: begin
              mul_b_q       <= MulWidth'(win_q);
              nf_log2_q[0]  <= eu_refine_nf_log2(len_q[0], win_q);
              nf_log2_q[1]  <= eu_refine_nf_log2(len_q[1], win_q);
              spec_offset_q <= ScratchInfoBytes + stride_q * NumCh;
            end
            4'd1: begin
              span_base_q <= scratch_base_q + addr_t'(eu_off_refine_span(job_i.mode, 3'd0));
              spec_base_q <= scratch_base_q + addr_t'(spec_offset_q);
            end
            4'd3: begin
              span_start_q[0] <= pos_t'({t_coarse_q[0], 24'd0}) - pos_t'(product);
              span_start_q[1] <= pos_t'({t_coarse_q[1], 24'd0}) - pos_t'(product);
            end
            4'd4: begin
              step_q  <= '0;
              state_q <= (win_q < 12'd4 || chan_mask_q == '0) ? StRespond : StXcorrReq;
              if (win_q < 12'd4 || chan_mask_q == '0) begin
                status_q <= RefineNoPeak;
              end
            end
            default: ;
          endcase
        end

        StXcorrReq: begin
          if (abort_q || abort_i) begin
            state_q <= StDrain;
          end else if (xcorr_fire) begin
            state_q <= StSpanReq;
          end
        end

        StSpanReq: begin
          if (abort_q || abort_i) begin
            state_q <= StDrain;
          end else if (span_fire) begin
            state_q <= StSpanRun;
          end
        end

        StSpanRun: begin
          if (abort_q || error_q) begin
            state_q <= StDrain;
          end else if (!span_open_q && !xcorr_open_q) begin
            span_written_q <= 1'b0;
            if (!post_q) begin
              post_q  <= 1'b1;
              state_q <= StXcorrReq;
            end else begin
              post_q  <= 1'b0;
              state_q <= StSearch;
            end
          end
        end

        StSearch: begin
          if (search_o) begin
            state_q <= StSearchWait;
          end
        end

        StSearchWait: begin
          if (search_done_i) begin
            peak_q  <= {peak_post_i, peak_pre_i};
            post_q  <= 1'b0;
            step_q  <= '0;
            state_q <= found_i ? StSnapSetup : StRespond;
            if (!found_i) begin
              status_q <= RefineNoPeak;
            end
          end
        end

        // Snapshot chunk: the nine lags around the chosen peak.
        StSnapSetup: begin
          step_q <= step_q + 1'b1;
          case (step_q)
            4'd0: begin
              mul_b_q <= MulWidth'(peak_q[post_q] - index_t'(4));
            end
            4'd3: begin
              low_sum_q <= (HalfWidth + 1)'(span_start_q[post_q][HalfWidth-1:0])
                         + (HalfWidth + 1)'(product[HalfWidth-1:0]);
            end
            4'd4: begin
              chunk_start_q <= {
                span_start_q[post_q][PosWidth-1:HalfWidth]
                    + HalfWidth'(pos_t'(product) >> HalfWidth) + HalfWidth'(low_sum_q[HalfWidth]),
                low_sum_q[HalfWidth-1:0]
              };
              snap_q <= 1'b1;
              step_q <= '0;
              state_q <= StChunkReq;
            end
            default: ;
          endcase
        end

        StChunkReq: begin
          if (abort_q || abort_i) begin
            state_q <= StDrain;
          end else if (span_fire) begin
            state_q <= StChunkRun;
          end
        end

        StChunkRun: begin
          if (abort_q || error_q) begin
            state_q <= StDrain;
          end else if (!span_open_q && !snap_busy_i && !span_fire) begin
            step_q  <= '0;
            state_q <= StFine;
          end
        end

        StFine: begin
          if (step_q == '0) begin
            step_q <= 4'd1;
          end else if (fine_done_i) begin
            fine_q[post_q] <= fine_offset_i;
            step_q         <= '0;
            if (!post_q) begin
              post_q  <= 1'b1;
              state_q <= StSnapSetup;
            end else begin
              post_q  <= 1'b0;
              state_q <= StConvert;
            end
          end
        end

        // t = span start + (peak + fine) (1 + a), rounded to 1/256 sample. An interval that
        // moved by more than the coarse estimate can be off ends the pass with RefineNoPeak
        // before the first time is written.
        StConvert: begin
          step_q <= step_q + 1'b1;
          case (step_q)
            4'd0: begin
              mul_b_q <= MulWidth'({peak_q[post_q], 8'd0}) + MulWidth'(fine_q[post_q]);
              shift_q <= shift;
            end
            4'd1: begin
              shift_size_q <= shift_q[ShiftWidth-1] ? ShiftWidth'(-shift_q) : ShiftWidth'(shift_q);
            end
            4'd2: begin
              if (!post_q && shift_beyond) begin
                status_q <= RefineNoPeak;
                step_q   <= '0;
                state_q  <= StRespond;
              end
            end
            4'd3: begin
              low_sum_q <= (HalfWidth + 1)'({span_start_q[post_q][HalfWidth-9:0], 8'd0})
                         + (HalfWidth + 1)'(product[HalfWidth-1:0])
                         + (HalfWidth + 1)'(64'd1 << (PhaseFracWidth - 1));
            end
            4'd4: begin
              t_coarse_q[post_q] <= total[PosWidth+7:PhaseFracWidth];
              step_q <= '0;
              if (post_q) begin
                state_q <= StRespond;
              end else begin
                post_q <= 1'b1;
              end
            end
            default: ;
          endcase
        end

        StRespond: begin
          rsp_valid_o  <= 1'b1;
          rsp_o.status <= status_q;
          rsp_o.t_pre  <= t_coarse_q[0];
          rsp_o.t_post <= t_coarse_q[1];
          snap_q       <= 1'b0;
          state_q      <= StIdle;
        end

        // Stop and wait until the resampler and the correlation have finished their traffic.
        StDrain: begin
          if (!span_open_q && !snap_busy_i && !xcorr_open_q && !xcorr_fire) begin
            status_q <= abort_q ? RefineAborted : RefineAxiError;
            state_q  <= StRespond;
          end
        end

        default: state_q <= StIdle;
      endcase

      if ((state_q == StChunkRun || state_q == StSpanRun) && span_done_i && span_error_i) begin
        state_q <= StDrain;
      end
      if (state_q == StSpanRun && xcorr_done_i && xcorr_error_i) begin
        state_q <= StDrain;
      end
      if (abort_q && (state_q == StSetup || state_q == StSearch || state_q == StSearchWait
                      || state_q == StSnapSetup || state_q == StFine || state_q == StConvert)) begin
        state_q <= StDrain;
      end
    end
  end

  // ASSERTIONS
  busy_matches_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q == (state_q != StIdle))
  else $error("%m: busy flop differs from the pass state");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      span_valid_o && !span_ready_i && !abort_i |=> span_valid_o && $stable(
      span_o
  ))
  else $error("%m: span request changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) span_fire |-> !span_open_q)
  else $error("%m: second span requested while one is open");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xcorr_valid_o && !xcorr_ready_i && !abort_i |=> xcorr_valid_o && $stable(
      xcorr_cmd_o
  ))
  else $error("%m: correlation command changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) xcorr_fire |-> !xcorr_open_q && !snap_q)
  else $error("%m: correlation command while one is open");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      span_fire && !snap_q |-> xcorr_open_q || xcorr_done_i)
  else $error("%m: scratch span without its correlation command");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      span_written_q |-> !span_open_q && !snap_q && state_q != StXcorrReq && state_q != StSpanReq)
  else $error("%m: span offered to the correlation before it is in scratch");

  assert property (@(posedge clk_i) disable iff (!rst_ni) xcorr_done_i |-> xcorr_open_q)
  else $error("%m: correlation done with no command open");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StXcorrReq |-> spec_base_q == job_i.scratch_base + addr_t'(eu_off_refine_spec(
      job_i.mode
  )) && stride_q == eu_refine_span_stride(
      job_i.mode
  ))
  else $error("%m: scratch arrays differ from the package layout");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o |-> !span_open_q && !xcorr_open_q)
  else $error("%m: response with a span or a correlation still open");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && rsp_o.status == RefineOk |-> !shift_beyond)
  else $error("%m: refined interval beyond the interval bound");

endmodule
