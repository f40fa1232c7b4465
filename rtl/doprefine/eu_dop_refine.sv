// Second Doppler pass: lag profiles of both spans, same-path peaks and fine timing.
module eu_dop_refine
  import eu_pkg::*;
#(
    parameter eu_cfg_t     Cfg       = EuCfgDefault,
    parameter type         span_t    = eu_rs_span_t,
    parameter type         point_t   = eu_rs_point_t,
    parameter type         ref_req_t = eu_ref_rd_req_t,
    parameter type         ref_rsp_t = eu_ref_rd_rsp_t,
    parameter type         rsp_t     = eu_refine_rsp_t,
    parameter type         fft_req_t = eu_fft_req_t,
    parameter type         fft_rsp_t = eu_fft_rsp_t,
    parameter type         mem_req_t = eu_mem_req_t,
    parameter type         mem_rsp_t = eu_mem_rsp_t,
    parameter type         cmd_t     = eu_dr_pkg::eu_dr_xcorr_cmd_t,
    parameter type         power_t   = eu_dr_pkg::eu_dr_power_t,
    parameter int unsigned ChunkLog2 = 4
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // pass control from eu_job_seq
    input  eu_job_t  job_i,
    input  logic     start_valid_i,
    output logic     start_ready_o,
    input  logic     abort_i,
    output logic     rsp_valid_o,
    output rsp_t     rsp_o,
    output logic     busy_o,
    // span requests to eu_resampler
    output logic     span_valid_o,
    input  logic     span_ready_i,
    output span_t    span_o,
    input  logic     point_valid_i,
    output logic     point_ready_o,
    input  point_t   point_i,
    input  logic     span_done_i,
    input  logic     span_error_i,
    // reference read port of eu_detector
    output ref_req_t ref_req_o,
    input  ref_rsp_t ref_rsp_i,
    // transform engine and scratch for the profile correlation
    output fft_req_t fft_req_o,
    input  fft_rsp_t fft_rsp_i,
    output mem_req_t rd_req_o,
    input  mem_rsp_t rd_rsp_i,
    output mem_req_t wr_req_o,
    input  mem_rsp_t wr_rsp_i
);

  // RESET RELEASE
  logic rst_n;

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned CorrWidth = 37;
  localparam int unsigned SnapLen = 9;
  localparam int unsigned IndexWidth = $clog2(2 * Cfg.RefineWinMax + 1);
  localparam int unsigned PosWidth = FrameIdxWidth + PhaseFracWidth;
  localparam int unsigned HalfWidth = PosWidth / 2;
  localparam int unsigned MulWidth = IndexWidth + TimeFracWidth + 1;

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

  // CORRELATION BY TRANSFORMS
  logic     xcorr_cmd_valid;
  logic     xcorr_cmd_ready;
  cmd_t     xcorr_cmd;
  logic     xcorr_abort;
  logic     power_valid;
  logic     power_ready;
  power_t   power;
  logic     xcorr_done;
  logic     xcorr_error;
  ref_req_t xcorr_ref_req;
  ref_rsp_t xcorr_ref_rsp;
  ref_req_t mac_ref_req;
  ref_rsp_t mac_ref_rsp;

  always_comb begin
    xcorr_cmd             = '0;
    xcorr_cmd.post        = post_q;
    xcorr_cmd.bank        = bank_q[post_q];
    xcorr_cmd.len         = len_q[post_q];
    xcorr_cmd.win         = win_q;
    xcorr_cmd.nf_log2     = nf_log2_q[post_q];
    xcorr_cmd.chan_mask   = chan_mask_q;
    xcorr_cmd.span_base   = span_base_q;
    xcorr_cmd.span_stride = stride_q;
    xcorr_cmd.spec_base   = spec_base_q;
  end

  assign xcorr_cmd_valid = state_q == StXcorrReq && !abort_q && !abort_i;

  // A failed span never completes in scratch, so the correlation is stopped with it.
  assign xcorr_abort = abort_i || abort_q || error_q;

  eu_dr_xcorr #(
      .Cfg      (Cfg),
      .fft_req_t(fft_req_t),
      .fft_rsp_t(fft_rsp_t),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t),
      .ref_req_t(ref_req_t),
      .ref_rsp_t(ref_rsp_t),
      .cmd_t    (cmd_t),
      .power_t  (power_t)
  ) u_xcorr (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cmd_valid_i  (xcorr_cmd_valid),
      .cmd_ready_o  (xcorr_cmd_ready),
      .cmd_i        (xcorr_cmd),
      .span_ready_i (span_written_q),
      .abort_i      (xcorr_abort),
      .power_valid_o(power_valid),
      .power_ready_i(power_ready),
      .power_o      (power),
      .done_o       (xcorr_done),
      .error_o      (xcorr_error),
      .fft_req_o    (fft_req_o),
      .fft_rsp_i    (fft_rsp_i),
      .rd_req_o     (rd_req_o),
      .rd_rsp_i     (rd_rsp_i),
      .wr_req_o     (wr_req_o),
      .wr_rsp_i     (wr_rsp_i),
      .ref_req_o    (xcorr_ref_req),
      .ref_rsp_i    (xcorr_ref_rsp)
  );

  // REFERENCE PORT SHARING
  // The correlation owns the port from its command to its done, the snapshot lanes otherwise.
  always_comb begin
    ref_req_o     = xcorr_open_q ? xcorr_ref_req : mac_ref_req;
    xcorr_ref_rsp = ref_rsp_i;
    mac_ref_rsp   = ref_rsp_i;
    if (xcorr_open_q) begin
      mac_ref_rsp.ready = 1'b0;
      mac_ref_rsp.valid = 1'b0;
    end else begin
      xcorr_ref_rsp.ready = 1'b0;
      xcorr_ref_rsp.valid = 1'b0;
    end
  end

  // SNAPSHOT CORRELATOR
  logic                                           mac_start;
  logic                                           mac_stop;
  logic                                           mac_point_ready;
  logic                                           mac_busy;
  logic [SnapLen-1:0][NumCh-1:0][2*CorrWidth-1:0] snapshot;

  assign mac_stop = abort_q || error_q;

  eu_dr_snap #(
      .Cfg      (Cfg),
      .ref_req_t(ref_req_t),
      .ref_rsp_t(ref_rsp_t),
      .ChunkLog2(ChunkLog2)
  ) u_snap (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .start_i      (mac_start),
      .stop_i       (mac_stop),
      .run_i        (state_q == StChunkRun),
      .len_i        (len_q[post_q]),
      .post_i       (post_q),
      .bank_i       (bank_q[post_q]),
      .chan_mask_i  (chan_mask_q),
      .point_valid_i(point_valid_i),
      .point_ready_o(mac_point_ready),
      .point_i      (point_i.sample),
      .ref_req_o    (mac_ref_req),
      .ref_rsp_i    (mac_ref_rsp),
      .snap_o       (snapshot),
      .busy_o       (mac_busy)
  );

  // Points are dropped while the pass stops, so the resampler can drain.
  assign point_ready_o = mac_point_ready || (mac_stop && state_q == StDrain);

  // PROFILES AND PEAK SEARCH
  logic                       profile_idle;
  logic                       search;
  logic                       search_done;
  logic                       found;
  logic signed [IndexWidth:0] align;
  index_t                     peak_pre;
  index_t                     peak_post;

  assign search = state_q == StSearch && profile_idle;

  eu_dr_profile #(
      .Cfg    (Cfg),
      .power_t(power_t)
  ) u_profile (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (start_valid_i && start_ready_o),
      .stop_i       (abort_q),
      .win_i        (win_q),
      .power_valid_i(power_valid),
      .power_ready_o(power_ready),
      .power_post_i (post_q),
      .power_i      (power),
      .idle_o       (profile_idle),
      .search_i     (search),
      .done_o       (search_done),
      .found_o      (found),
      .align_o      (align),
      .peak_pre_o   (peak_pre),
      .peak_post_o  (peak_post)
  );

  // FINE TIMING
  logic               fine_start;
  logic               fine_done;
  logic signed [10:0] fine_offset;

  eu_dr_fine u_fine (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (fine_start),
      .stop_i      (abort_q),
      .snap_i      (snapshot),
      .grid_valid_o(),
      .grid_power_o(),
      .done_o      (fine_done),
      .offset_o    (fine_offset)
  );

  // SPAN REQUEST
  // A profile span goes whole to scratch, a snapshot span streams its points to the lanes.
  logic span_fire;
  logic xcorr_fire;

  assign span_fire  = span_valid_o && span_ready_i;
  assign xcorr_fire = xcorr_cmd_valid && xcorr_cmd_ready;

  always_comb begin
    span_o = '0;
    span_o.start = snap_q ? chunk_start_q : span_start_q[post_q];
    span_o.step = ratio_q;
    span_o.count      = snap_q ? 16'(len_q[post_q]) + 16'(SnapLen - 1)
                               : 16'(len_q[post_q]) + 16'({win_q, 1'b0});
    span_o.cd_step_in = cd_step_q;
    span_o.rot_origin = span_start_q[post_q][PosWidth-1:PhaseFracWidth];
    span_o.chan_mask = chan_mask_q;
    span_o.to_scratch = !snap_q;
    span_o.base = span_base_q;
    span_o.stride = stride_q;
  end

  assign span_valid_o = (state_q == StSpanReq || state_q == StChunkReq) && !abort_q && !abort_i
                        && step_q == '0;
  assign mac_start = span_fire && snap_q;

  // CONTROL
  logic [ HalfWidth:0] low_sum_q;
  logic [PosWidth+7:0] total;  // refined time with 40 fractional bits

  assign total = {
    span_start_q[post_q][PosWidth-1:HalfWidth-8] + (PosWidth - HalfWidth + 8)'(product >> HalfWidth)
        + (PosWidth - HalfWidth + 8)'(low_sum_q[HalfWidth]),
    low_sum_q[HalfWidth-1:0]
  };

  assign start_ready_o = state_q == StIdle && rst_n;
  assign busy_o = state_q != StIdle;
  assign fine_start = state_q == StFine && step_q == '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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
      end else if (xcorr_done) begin
        xcorr_open_q <= 1'b0;
      end
      if (state_q != StIdle && ((span_done_i && span_error_i) || (xcorr_done && xcorr_error))) begin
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
          if (search) begin
            state_q <= StSearchWait;
          end
        end

        StSearchWait: begin
          if (search_done) begin
            peak_q  <= {peak_post, peak_pre};
            post_q  <= 1'b0;
            step_q  <= '0;
            state_q <= found ? StSnapSetup : StRespond;
            if (!found) begin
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
          end else if (!span_open_q && !mac_busy && !span_fire) begin
            step_q  <= '0;
            state_q <= StFine;
          end
        end

        StFine: begin
          if (step_q == '0) begin
            step_q <= 4'd1;
          end else if (fine_done) begin
            fine_q[post_q] <= fine_offset;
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

        // t = span start + (peak + fine) (1 + a), rounded to 1/256 sample.
        StConvert: begin
          step_q <= step_q + 1'b1;
          case (step_q)
            4'd0: begin
              mul_b_q <= MulWidth'({peak_q[post_q], 8'd0}) + MulWidth'(fine_q[post_q]);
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
          if (!span_open_q && !mac_busy && !xcorr_open_q && !xcorr_fire) begin
            status_q <= abort_q ? RefineAborted : RefineAxiError;
            state_q  <= StRespond;
          end
        end

        default: state_q <= StIdle;
      endcase

      if ((state_q == StChunkRun || state_q == StSpanRun) && span_done_i && span_error_i) begin
        state_q <= StDrain;
      end
      if (state_q == StSpanRun && xcorr_done && xcorr_error) begin
        state_q <= StDrain;
      end
      if (abort_q && (state_q == StSetup || state_q == StSearch || state_q == StSearchWait
                      || state_q == StSnapSetup || state_q == StFine || state_q == StConvert)) begin
        state_q <= StDrain;
      end
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_n)
      span_valid_o && !span_ready_i && !abort_i |=> span_valid_o && $stable(
      span_o
  ))
  else $error("%m: span request changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_n) span_fire |-> !span_open_q)
  else $error("%m: second span requested while one is open");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      xcorr_cmd_valid && !xcorr_cmd_ready && !abort_i |=> xcorr_cmd_valid && $stable(
      xcorr_cmd
  ))
  else $error("%m: correlation command changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_n) xcorr_fire |-> !xcorr_open_q && !snap_q)
  else $error("%m: correlation command while one is open");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      span_fire && !snap_q |-> xcorr_open_q || xcorr_done)
  else $error("%m: scratch span without its correlation command");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      span_written_q |-> !span_open_q && !snap_q && state_q != StXcorrReq && state_q != StSpanReq)
  else $error("%m: span offered to the correlation before it is in scratch");

  assert property (@(posedge clk_i) disable iff (!rst_n) xcorr_done |-> xcorr_open_q)
  else $error("%m: correlation done with no command open");

  assert property (@(posedge clk_i) disable iff (!rst_n) power_valid |-> xcorr_open_q && !snap_q)
  else $error("%m: channel power outside a correlation");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      point_valid_i && point_ready_o && point_i.last && !mac_stop |-> state_q == StChunkRun)
  else $error("%m: span point outside a snapshot chunk");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      state_q == StXcorrReq |-> spec_base_q == job_i.scratch_base + addr_t'(eu_off_refine_spec(
      job_i.mode
  )) && stride_q == eu_refine_span_stride(
      job_i.mode
  ))
  else $error("%m: scratch arrays differ from the package layout");

  assert property (@(posedge clk_i) disable iff (!rst_n) !(ref_req_o.valid && !xcorr_open_q
                                                             && xcorr_ref_req.valid))
  else $error("%m: reference read from the correlation outside its command");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      rsp_valid_o |-> !span_open_q && !xcorr_open_q)
  else $error("%m: response with a span or a correlation still open");

endmodule
