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
    parameter int unsigned ChunkLog2 = 7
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
    input  ref_rsp_t ref_rsp_i
);

  localparam int unsigned Chunk = 1 << ChunkLog2;
  localparam int unsigned LagWidth = ChunkLog2 + 1;
  localparam int unsigned CorrWidth = 37;
  localparam int unsigned SnapLen = 9;
  localparam int unsigned IndexWidth = $clog2(2 * Cfg.RefineWinMax + 1);
  localparam int unsigned PosWidth = FrameIdxWidth + PhaseFracWidth;
  localparam int unsigned HalfWidth = PosWidth / 2;
  localparam int unsigned MulWidth = IndexWidth + TimeFracWidth + 1;
  localparam int unsigned RefFifoDepth = 4;

  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [IndexWidth-1:0] index_t;

  typedef enum logic [3:0] {
    StIdle,
    StSetup,
    StChunkReq,
    StChunkRun,
    StChunkNext,
    StSearch,
    StSearchWait,
    StSnapSetup,
    StFine,
    StConvert,
    StRespond,
    StDrain
  } state_e;

  // PASS SETTINGS
  state_e state_q;
  logic post_q;  // working on the postamble span
  logic snap_q;  // chunk is a fine-timing snapshot
  time_t [1:0] t_coarse_q;
  logic [35:0] ratio_q;
  logic signed [31:0] cd_step_q;
  ch_mask_t chan_mask_q;
  logic [1:0][12:0] len_q;
  logic [1:0] bank_q;
  logic [11:0] win_q;
  index_t size_q;
  pos_t [1:0] span_start_q;
  pos_t chunk_start_q;
  index_t chunk_base_q;  // profile index of the chunk's first lag
  logic [LagWidth-1:0] chunk_lags_q;
  logic [3:0] step_q;  // sub-step inside a state
  logic abort_q;
  logic error_q;
  logic span_open_q;  // span taken and not yet done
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

  // CORRELATOR
  logic                                    mac_start;
  logic                                    mac_stop;
  logic                                    mac_point_ready;
  cplx16_t [   NumCh-1:0]                  mac_point;
  logic                                    ref_fifo_empty;
  logic                                    ref_pop;
  logic    [        15:0]                  ref_word;
  logic                                    lag_valid;
  logic    [LagWidth-1:0]                  lag;
  logic    [   NumCh-1:0][2*CorrWidth-1:0] lag_corr;
  logic                                    mac_busy;

  assign mac_stop = abort_q || error_q;

  always_comb begin
    for (int ch = 0; ch < NumCh; ch++) begin
      mac_point[ch] = point_i.sample[ch];
    end
  end

  eu_dr_mac #(
      .Cfg      (Cfg),
      .ChunkLog2(ChunkLog2)
  ) u_mac (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (mac_start),
      .stop_i       (mac_stop),
      .len_i        (len_q[post_q]),
      .lags_i       (chunk_lags_q),
      .chan_mask_i  (chan_mask_q),
      .point_valid_i(point_valid_i && state_q == StChunkRun),
      .point_ready_o(mac_point_ready),
      .point_i      (mac_point),
      .ref_valid_i  (!ref_fifo_empty),
      .ref_ready_o  (ref_pop),
      .ref_re_i     (ref_word[7:0]),
      .ref_im_i     (ref_word[15:8]),
      .lag_valid_o  (lag_valid),
      .lag_o        (lag),
      .corr_o       (lag_corr),
      .busy_o       (mac_busy)
  );

  // Points are dropped while the pass stops, so the resampler can drain.
  assign point_ready_o = mac_point_ready || (mac_stop && state_q == StDrain);

  // REFERENCE PREFETCH
  // Samples 0 to L - 1 of the span's reference, in order, through the detector's port.
  logic [12:0] ref_next_q;
  logic [ 2:0] ref_in_flight_q;
  logic [ 2:0] ref_fifo_count;
  logic        ref_issue;
  logic        ref_fire;
  logic        ref_flush;

  assign ref_flush = mac_start || mac_stop;
  assign ref_issue = state_q == StChunkRun && !mac_stop && ref_next_q < len_q[post_q]
                     && 3'(ref_fifo_count) + ref_in_flight_q < 3'(RefFifoDepth);
  assign ref_fire = ref_issue && ref_rsp_i.ready;

  always_comb begin
    ref_req_o       = '0;
    ref_req_o.valid = ref_issue;
    ref_req_o.post  = post_q;
    ref_req_o.bank  = bank_q[post_q];
    ref_req_o.addr  = ref_next_q[11:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_next_q      <= '0;
      ref_in_flight_q <= '0;
    end else begin
      if (mac_start) begin
        ref_next_q <= '0;
      end else if (ref_fire) begin
        ref_next_q <= ref_next_q + 1'b1;
      end
      ref_in_flight_q <= ref_in_flight_q + 3'(ref_fire) - 3'(ref_rsp_i.valid);
    end
  end

  // Data of reads issued before a flush still arrives and is dropped.
  logic [2:0] ref_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_drop_q <= '0;
    end else if (ref_flush) begin
      ref_drop_q <= ref_in_flight_q - 3'(ref_rsp_i.valid);
    end else if (ref_rsp_i.valid && ref_drop_q != '0) begin
      ref_drop_q <= ref_drop_q - 1'b1;
    end
  end

  eu_fifo #(
      .Width(16),
      .Depth(RefFifoDepth)
  ) u_ref_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(ref_flush),
      .push_i (ref_rsp_i.valid && ref_drop_q == '0),
      .data_i ({ref_rsp_i.im, ref_rsp_i.re}),
      .full_o (),
      .pop_i  (ref_pop),
      .data_o (ref_word),
      .empty_o(ref_fifo_empty),
      .count_o(ref_fifo_count)
  );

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
      .Cfg(Cfg)
  ) u_profile (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (start_valid_i && start_ready_o),
      .stop_i     (abort_q),
      .win_i      (win_q),
      .lag_valid_i(lag_valid && !snap_q),
      .lag_post_i (post_q),
      .lag_index_i(chunk_base_q + index_t'(lag)),
      .corr_i     (lag_corr),
      .idle_o     (profile_idle),
      .search_i   (search),
      .done_o     (search_done),
      .found_o    (found),
      .align_o    (align),
      .peak_pre_o (peak_pre),
      .peak_post_o(peak_post)
  );

  // SNAPSHOT AND FINE TIMING
  logic        [SnapLen-1:0][NumCh-1:0][2*CorrWidth-1:0] snapshot_q;
  logic                                                  fine_start;
  logic                                                  fine_done;
  logic signed [       10:0]                             fine_offset;

  always_ff @(posedge clk_i) begin
    if (lag_valid && snap_q) begin
      snapshot_q[lag[3:0]] <= lag_corr;
    end
  end

  eu_dr_fine u_fine (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (fine_start),
      .stop_i      (abort_q),
      .snap_i      (snapshot_q),
      .grid_valid_o(),
      .grid_power_o(),
      .done_o      (fine_done),
      .offset_o    (fine_offset)
  );

  // SPAN REQUEST
  logic span_fire;

  assign span_fire = span_valid_o && span_ready_i;

  always_comb begin
    span_o            = '0;
    span_o.start      = chunk_start_q;
    span_o.step       = ratio_q;
    span_o.count      = 16'(len_q[post_q]) + 16'(chunk_lags_q) - 16'd1;
    span_o.cd_step_in = cd_step_q;
    span_o.rot_origin = span_start_q[post_q][PosWidth-1:PhaseFracWidth];
    span_o.chan_mask  = chan_mask_q;
  end

  assign span_valid_o = state_q == StChunkReq && !abort_q && !abort_i && step_q == '0;
  assign mac_start    = span_fire;

  // CONTROL
  pos_t                chunk_step;  // K (1 + a)
  logic [ HalfWidth:0] low_sum_q;
  logic [PosWidth+7:0] total;  // refined time with 40 fractional bits

  assign chunk_step = pos_t'(ratio_q) << ChunkLog2;
  assign total = {
    span_start_q[post_q][PosWidth-1:HalfWidth-8] + (PosWidth - HalfWidth + 8)'(product >> HalfWidth)
        + (PosWidth - HalfWidth + 8)'(low_sum_q[HalfWidth]),
    low_sum_q[HalfWidth-1:0]
  };

  assign start_ready_o = state_q == StIdle && rst_ni;
  assign busy_o = state_q != StIdle;
  assign fine_start = state_q == StFine && step_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      post_q        <= 1'b0;
      snap_q        <= 1'b0;
      t_coarse_q    <= '0;
      ratio_q       <= '0;
      cd_step_q     <= '0;
      chan_mask_q   <= '0;
      len_q         <= '0;
      bank_q        <= '0;
      win_q         <= '0;
      size_q        <= '0;
      span_start_q  <= '0;
      chunk_start_q <= '0;
      chunk_base_q  <= '0;
      chunk_lags_q  <= '0;
      step_q        <= '0;
      abort_q       <= 1'b0;
      error_q       <= 1'b0;
      span_open_q   <= 1'b0;
      status_q      <= RefineOk;
      fine_q[0]     <= '0;
      fine_q[1]     <= '0;
      peak_q        <= '0;
      mul_b_q       <= '0;
      low_sum_q     <= '0;
      rsp_valid_o   <= 1'b0;
      rsp_o         <= '0;
    end else begin
      rsp_valid_o <= 1'b0;

      if (span_fire) begin
        span_open_q <= 1'b1;
      end else if (span_done_i) begin
        span_open_q <= 1'b0;
      end
      if (span_done_i && span_error_i && state_q != StIdle) begin
        error_q <= 1'b1;
      end
      if (abort_i && state_q != StIdle) begin
        abort_q <= 1'b1;
      end

      case (state_q)
        StIdle: begin
          abort_q <= 1'b0;
          error_q <= 1'b0;
          if (start_valid_i) begin
            t_coarse_q <= {job_i.t_post, job_i.t_pre};
            ratio_q <= job_i.ratio;
            cd_step_q <= job_i.cd_step_in;
            chan_mask_q <= job_i.chan_mask;
            len_q <= {job_i.mode.post_len, job_i.mode.pre_len};
            bank_q <= {job_i.mode.post_bank, job_i.mode.pre_bank};
            win_q       <= (job_i.mode.refine_win > 12'(Cfg.RefineWinMax)) ?
                12'(Cfg.RefineWinMax) : job_i.mode.refine_win;
            post_q <= 1'b0;
            snap_q <= 1'b0;
            step_q <= '0;
            status_q <= RefineOk;
            state_q <= StSetup;
          end
        end

        // Span start t - W_r (1 + a), the preamble then the postamble.
        StSetup: begin
          step_q <= step_q + 1'b1;
          case (step_q)
            4'd0: begin
              mul_b_q <= MulWidth'(win_q);
              size_q  <= index_t'((IndexWidth + 1)'(win_q) * 2 + 1);
            end
            4'd3: begin
              span_start_q[0] <= pos_t'({t_coarse_q[0], 24'd0}) - pos_t'(product);
              span_start_q[1] <= pos_t'({t_coarse_q[1], 24'd0}) - pos_t'(product);
            end
            4'd4: begin
              chunk_start_q <= span_start_q[0];
              chunk_base_q  <= '0;
              chunk_lags_q  <= lags_from(size_q, '0);
              step_q        <= '0;
              state_q       <= (win_q < 12'd4 || chan_mask_q == '0) ? StRespond : StChunkReq;
              if (win_q < 12'd4 || chan_mask_q == '0) begin
                status_q <= RefineNoPeak;
              end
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
            state_q <= snap_q ? StFine : StChunkNext;
          end
        end

        // The next chunk starts K (1 + a) later, added in two halves.
        StChunkNext: begin
          step_q <= step_q + 1'b1;
          case (step_q)
            4'd0: begin
              low_sum_q <= (HalfWidth + 1)'(chunk_start_q[HalfWidth-1:0])
                         + (HalfWidth + 1)'(chunk_step[HalfWidth-1:0]);
              chunk_base_q <= chunk_base_q + index_t'(Chunk);
            end
            default: begin
              chunk_start_q <= {
                chunk_start_q[PosWidth-1:HalfWidth]
                    + HalfWidth'(chunk_step >> HalfWidth)
                    + HalfWidth'(low_sum_q[HalfWidth]),
                low_sum_q[HalfWidth-1:0]
              };
              chunk_lags_q <= lags_from(size_q, chunk_base_q);
              step_q <= '0;
              if (chunk_base_q < size_q) begin
                state_q <= StChunkReq;
              end else if (!post_q) begin
                post_q        <= 1'b1;
                chunk_start_q <= span_start_q[1];
                chunk_base_q  <= '0;
                chunk_lags_q  <= lags_from(size_q, '0);
                state_q       <= StChunkReq;
              end else begin
                state_q <= StSearch;
              end
            end
          endcase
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
              chunk_lags_q <= LagWidth'(SnapLen);
              snap_q <= 1'b1;
              step_q <= '0;
              state_q <= StChunkReq;
            end
            default: ;
          endcase
        end

        StFine: begin
          if (step_q == '0) begin
            step_q <= 4'd1;
          end else if (fine_done) begin
            fine_q[post_q] <= fine_offset;
            step_q         <= '0;
            if (!post_q) begin
              post_q  <= 1'b1;
              snap_q  <= 1'b0;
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
          state_q      <= StIdle;
        end

        // Stop and wait until the resampler has returned every burst of the open span.
        StDrain: begin
          if (!span_open_q && !mac_busy) begin
            status_q <= abort_q ? RefineAborted : RefineAxiError;
            state_q  <= StRespond;
          end
        end

        default: state_q <= StIdle;
      endcase

      if (state_q == StChunkRun && span_done_i && span_error_i) begin
        state_q <= StDrain;
      end
      if (abort_q && (state_q == StSetup || state_q == StChunkNext || state_q == StSearch
                      || state_q == StSearchWait || state_q == StSnapSetup
                      || state_q == StFine || state_q == StConvert)) begin
        state_q <= StDrain;
      end
    end
  end

  function automatic logic [LagWidth-1:0] lags_from(input index_t size, input index_t base);
    index_t left;
    left = size - base;
    return (left > index_t'(Chunk)) ? LagWidth'(Chunk) : LagWidth'(left);
  endfunction

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      span_valid_o && !span_ready_i && !abort_i |=> span_valid_o && $stable(
      span_o
  ))
  else $error("%m: span request changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) span_fire |-> !span_open_q)
  else $error("%m: second span requested while one is open");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      point_valid_i && point_ready_o && point_i.last && !mac_stop |-> state_q == StChunkRun)
  else $error("%m: span point outside a chunk");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lag_valid && !snap_q |-> chunk_base_q + index_t'(lag) < size_q)
  else $error("%m: profile index past 2 W_r + 1");

  assert property (@(posedge clk_i) disable iff (!rst_ni) lag_valid && snap_q |-> lag < 9)
  else $error("%m: snapshot lag out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_rsp_i.valid |-> ref_in_flight_q != '0)
  else $error("%m: reference data with no read in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> !span_open_q)
  else $error("%m: response with a span still open");

endmodule
