// Ring read-back, carrier Doppler removal and polyphase resampling to rate B.
module eu_resampler
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg       = EuCfgDefault,
    parameter type     mem_req_t = eu_mem_req_t,
    parameter type     mem_rsp_t = eu_mem_rsp_t,
    parameter type     span_t    = eu_rs_span_t,
    parameter type     point_t   = eu_rs_point_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  eu_job_t      job_i,
    input  logic         abort_i,
    input  eu_tbl_wr_t   tbl_wr_i,
    input  frame_idx_t   commit_ptr_i,
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    input  eu_blk_cmd_t  cmd_i,
    output logic         done_valid_o,
    output eu_blk_done_t done_o,
    // refinement spans at rate fb, streamed or written to scratch
    input  logic         span_valid_i,
    output logic         span_ready_o,
    input  span_t        span_i,
    output logic         point_valid_o,
    input  logic         point_ready_i,
    output point_t       point_o,
    output logic         span_done_o,
    output logic         span_error_o,
    output mem_req_t     rd_req_o,
    input  mem_rsp_t     rd_rsp_i,
    output mem_req_t     wr_req_o,
    input  mem_rsp_t     wr_rsp_i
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

  // SIZES
  localparam int unsigned RelWidth = 20;  // frames from the first one a block reads
  localparam int unsigned WinLog2 = 7;  // window of 128 frames
  localparam int unsigned WinDepth = 2 << WinLog2;
  localparam int unsigned WinAddrWidth = WinLog2 + 1;
  localparam int unsigned PosWidth = FrameIdxWidth + PhaseFracWidth;
  localparam int unsigned SpanWidth = 52;
  localparam int unsigned Lanes = 4;
  localparam int unsigned PointDepth = 4;

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StRun,
    StFinish,
    StDone
  } state_e;

  // BLOCK CONTROL
  state_e                      state_q;
  logic        [          2:0] setup_q;
  eu_blk_cmd_t                 cmd_q;
  logic                        abort_q;
  logic        [ PosWidth-1:0] pos_first_q;
  logic        [ PosWidth-1:0] pos_next_q;  // first position of the next block
  logic        [         14:0] count_q;  // outputs per channel
  logic        [          6:0] taps_q;
  logic        [         13:0] mul_count_q;
  logic        [         49:0] span_product;
  logic        [SpanWidth-1:0] span_q;
  logic        [         50:0] block_step_q;
  logic                        pos_carry_q;
  logic        [         39:0] pos_low_q;
  frame_idx_t                  first_frame_q;
  logic        [ RelWidth-1:0] last_rel_q;
  logic        [         31:0] phase_base_q;
  logic        [         31:0] stride_q;
  addr_t                       array_base_q;
  logic        [          5:0] half_span;  // taps below the output position
  logic                        accept;  // block or span taken
  logic                        start;
  logic                        stop;
  logic                        span_mode_q;  // span for eu_dop_refine, not a block
  span_t                       span_req_q;
  logic                        points_mode;  // span streamed as points, not stored
  ch_mask_t                    chan_mask_q;
  logic        [         35:0] step;
  logic        [         31:0] rot_origin;
  logic signed [         31:0] cd_step;
  logic                        store_room;
  logic                        point_room;
  logic                        points_empty;
  logic                        points_drained;
  logic                        fetch_idle;
  logic                        fetch_error;
  logic                        core_busy;
  logic                        store_idle;
  logic                        store_error;
  logic                        span_fault;

  assign cmd_ready_o  = state_q == StIdle && !abort_i && rst_n;
  assign span_ready_o = state_q == StIdle && !abort_i && rst_n && !cmd_valid_i;
  assign step         = span_mode_q ? span_req_q.step : job_i.rs_step;
  assign rot_origin   = span_mode_q ? span_req_q.rot_origin[31:0] : job_i.t_pre[TimeFracWidth+:32];
  assign cd_step      = span_mode_q ? span_req_q.cd_step_in : job_i.cd_step_in;
  assign accept       = (cmd_valid_i && cmd_ready_o) || (span_valid_i && span_ready_o);
  assign start        = state_q == StSetup && setup_q == 3'd5 && !stop;
  assign stop         = abort_q || abort_i;
  assign half_span    = 6'((taps_q - 7'd1) >> 1);
  assign points_mode  = span_mode_q && !span_req_q.to_scratch;
  assign span_fault   = fetch_error || (span_req_q.to_scratch && store_error);

  eu_umul #(
      .AWidth    (36),
      .BWidth    (14),
      .ChunkWidth(14)
  ) u_span_mul (
      .clk_i    (clk_i),
      .a_i      (step),
      .b_i      (mul_count_q),
      .product_o(span_product)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= StIdle;
      setup_q       <= '0;
      cmd_q         <= '0;
      span_mode_q   <= 1'b0;
      span_req_q    <= '0;
      abort_q       <= 1'b0;
      pos_first_q   <= '0;
      pos_next_q    <= '0;
      count_q       <= '0;
      taps_q        <= '0;
      mul_count_q   <= '0;
      span_q        <= '0;
      block_step_q  <= '0;
      pos_carry_q   <= 1'b0;
      pos_low_q     <= '0;
      first_frame_q <= '0;
      last_rel_q    <= '0;
      phase_base_q  <= '0;
      stride_q      <= '0;
      array_base_q  <= '0;
      chan_mask_q   <= '0;
    end else begin
      if (state_q != StIdle && abort_i) begin
        abort_q <= 1'b1;
      end

      case (state_q)
        StIdle: begin
          abort_q <= 1'b0;
          if (cmd_valid_i && cmd_ready_o) begin
            span_mode_q <= 1'b0;
            cmd_q <= cmd_i;
            pos_first_q <= cmd_i.first ? job_i.rs_start : pos_next_q;
            count_q <= 15'((32'd1 << job_i.mode.n_log2) + 32'(job_i.mode.lg));
            taps_q      <= (job_i.mode.rs_taps == '0) ? 7'd1
                         : (job_i.mode.rs_taps > 7'(Cfg.RsTaps)) ? 7'(Cfg.RsTaps)
                         : job_i.mode.rs_taps;
            setup_q <= '0;
            state_q <= StSetup;
          end else if (span_valid_i && span_ready_o) begin
            span_mode_q <= 1'b1;
            span_req_q <= span_i;
            pos_first_q <= span_i.start;
            count_q <= 15'(span_i.count);
            taps_q      <= (job_i.mode.rs_taps == '0) ? 7'd1
                         : (job_i.mode.rs_taps > 7'(Cfg.RsTaps)) ? 7'(Cfg.RsTaps)
                         : job_i.mode.rs_taps;
            setup_q <= '0;
            state_q <= StSetup;
          end
        end

        // Span of the block from one product: (count - 1) step.
        StSetup: begin
          setup_q <= setup_q + 1'b1;
          if (stop) begin
            state_q <= StFinish;
          end
          case (setup_q)
            3'd0: begin
              mul_count_q   <= 14'(count_q - 15'd1);
              first_frame_q <= pos_first_q[PosWidth-1:PhaseFracWidth] - frame_idx_t'(half_span);
              stride_q      <= span_mode_q ? span_req_q.stride : eu_align256(32'(count_q) << 2);
              chan_mask_q   <= span_mode_q ? span_req_q.chan_mask : cmd_q.chan_mask;
            end
            3'd1: begin
              phase_base_q <= first_frame_q[31:0] - rot_origin;
              array_base_q <= span_mode_q ? span_req_q.base
                            : job_i.scratch_base + addr_t'(ScratchInfoBytes)
                            + (cmd_q.slot ? addr_t'(stride_q) << 3 : '0);
            end
            3'd3: begin
              span_q <= SpanWidth'(pos_first_q[PhaseFracWidth-1:0]) + SpanWidth'(span_product);
              block_step_q <= 51'(span_product) + 51'(step);
            end
            3'd4: begin
              last_rel_q  <= RelWidth'(span_q[SpanWidth-1:PhaseFracWidth]) + RelWidth'(taps_q)
                           - RelWidth'(1);
              {pos_carry_q, pos_low_q} <= 41'(pos_first_q[39:0]) + 41'(block_step_q[39:0]);
            end
            // A span leaves the job's accumulator where the last block put it.
            3'd5: begin
              if (!span_mode_q) begin
                pos_next_q <= {
                  pos_first_q[PosWidth-1:40] + (PosWidth - 40)'(block_step_q[50:40])
                             + (PosWidth - 40)'(pos_carry_q),
                  pos_low_q
                };
              end
              if (!stop) begin
                state_q <= StRun;
              end
            end
            default: ;
          endcase
        end

        // Idle flags settle one cycle after the start.
        StRun: begin
          state_q <= StFinish;
        end

        StFinish: begin
          if (fetch_idle && (points_mode ? points_drained : store_idle) && !core_busy) begin
            state_q <= StDone;
          end
        end

        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_o <= 1'b0;
      done_o       <= '0;
      span_done_o  <= 1'b0;
      span_error_o <= 1'b0;
    end else begin
      done_valid_o     <= state_q == StDone && !span_mode_q;
      span_done_o      <= state_q == StDone && span_mode_q;
      span_error_o     <= state_q == StDone && span_mode_q && span_fault;
      done_o.tag       <= cmd_q.tag;
      done_o.blk       <= cmd_q.blk;
      done_o.slot      <= cmd_q.slot;
      done_o.axi_error <= fetch_error || store_error;
    end
  end

  // RING FETCH
  logic                     win_we;
  logic  [WinAddrWidth-1:0] win_waddr;
  data_t                    win_wdata;
  logic                     win_re;
  logic  [WinAddrWidth-1:0] win_raddr;
  data_t                    win_rdata;
  logic  [      RelWidth:0] frames_written;
  logic  [    RelWidth-1:0] low_needed;

  eu_rs_fetch #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t),
      .RelWidth (RelWidth),
      .WinLog2  (WinLog2)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .start_i         (start),
      .stop_i          (stop),
      .clear_i         (accept),
      .ring_base_i     (job_i.mode.ring_base),
      .ring_log2_i     (job_i.mode.ring_log2),
      .first_frame_i   (first_frame_q),
      .last_rel_i      (last_rel_q),
      .phase_base_i    (phase_base_q),
      .cd_step_i       (cd_step),
      .commit_ptr_i    (commit_ptr_i),
      .low_needed_i    (low_needed),
      .rd_req_o        (rd_req_o),
      .rd_rsp_i        (rd_rsp_i),
      .win_we_o        (win_we),
      .win_waddr_o     (win_waddr),
      .win_wdata_o     (win_wdata),
      .frames_written_o(frames_written),
      .idle_o          (fetch_idle),
      .error_o         (fetch_error)
  );

  // INPUT WINDOW
  eu_ram_1r1w #(
      .Depth(WinDepth),
      .Width(DataWidth)
  ) u_window (
      .clk_i  (clk_i),
      .we_i   (win_we),
      .waddr_i(win_waddr),
      .wdata_i(win_wdata),
      .re_i   (win_re),
      .raddr_i(win_raddr),
      .rdata_o(win_rdata)
  );

  // TABLE WRITE REGISTER
  eu_tbl_wr_t tbl_wr;

  eu_tbl_wr_reg u_tbl_wr_reg (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .tbl_wr_i(tbl_wr_i),
      .tbl_wr_o(tbl_wr)
  );

  // FILTER
  logic                take;
  logic                res_valid;
  logic                res_half;
  logic                res_final;
  cplx16_t [Lanes-1:0] res_data;

  eu_rs_core #(
      .Cfg     (Cfg),
      .RelWidth(RelWidth),
      .WinLog2 (WinLog2)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tbl_wr_i        (tbl_wr),
      .start_i         (start),
      .stop_i          (stop),
      .frac_first_i    (pos_first_q[PhaseFracWidth-1:0]),
      .step_i          (step),
      .count_i         (count_q),
      .taps_i          (taps_q),
      .bank_i          (job_i.mode.rs_bank),
      .frames_written_i(frames_written),
      .low_needed_o    (low_needed),
      .room_i          (points_mode ? point_room : store_room),
      .take_o          (take),
      .win_re_o        (win_re),
      .win_raddr_o     (win_raddr),
      .win_rdata_i     (win_rdata),
      .res_valid_o     (res_valid),
      .res_half_o      (res_half),
      .res_final_o     (res_final),
      .res_data_o      (res_data),
      .busy_o          (core_busy)
  );

  // SCRATCH WRITER
  eu_rs_store #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (start && !points_mode),
      .stop_i      (stop),
      .clear_i     (accept),
      .array_base_i(array_base_q),
      .stride_i    (stride_q),
      .chan_mask_i (chan_mask_q),
      .room_o      (store_room),
      .take_i      (take && !points_mode),
      .res_valid_i (res_valid && !points_mode),
      .res_half_i  (res_half),
      .res_final_i (res_final),
      .res_data_i  (res_data),
      .wr_req_o    (wr_req_o),
      .wr_rsp_i    (wr_rsp_i),
      .idle_o      (store_idle),
      .error_o     (store_error)
  );

  // SPAN POINTS
  // Channels 0 to 3 come in the even half of an output and 4 to 7 in the odd one. A credit
  // per place in the queue keeps the filter from starting an output it could not hold.
  localparam int unsigned CreditWidth = $clog2(PointDepth + 1);

  cplx16_t [      Lanes-1:0] low_half_q;
  point_t                    point_in;
  point_t                    point_head;
  logic                      point_push;
  logic                      point_pop;
  logic                      points_full;
  logic                      point_load;
  logic    [CreditWidth-1:0] credit_q;
  logic    [           15:0] pushed_q;

  always_ff @(posedge clk_i) begin
    if (res_valid && !res_half) begin
      low_half_q <= res_data;
    end
  end

  always_comb begin
    point_in        = '0;
    point_in.last   = res_final;
    point_in.sample = {res_data, low_half_q};
  end

  assign point_push = points_mode && res_valid && res_half && !stop;
  assign point_pop = point_valid_o && point_ready_i;
  assign point_load = !points_empty && (!point_valid_o || point_ready_i);
  assign point_room = credit_q != '0;
  assign points_drained = points_empty && !point_valid_o;

  eu_fifo #(
      .Width($bits(point_t)),
      .Depth(PointDepth)
  ) u_points (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .flush_i(stop),
      .push_i (point_push),
      .data_i (point_in),
      .full_o (points_full),
      .pop_i  (point_load),
      .data_o (point_head),
      .empty_o(points_empty),
      .count_o()
  );

  // POINT OUTPUT REGISTER
  // A pipeline register rather than eu_skid, because an abort must drop the point it holds.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      point_valid_o <= 1'b0;
    end else if (stop) begin
      point_valid_o <= 1'b0;
    end else if (point_load) begin
      point_valid_o <= 1'b1;
    end else if (point_ready_i) begin
      point_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (point_load) begin
      point_o <= point_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
      pushed_q <= '0;
    end else if (start) begin
      credit_q <= CreditWidth'(PointDepth);
      pushed_q <= '0;
    end else begin
      credit_q <= credit_q - CreditWidth'(take && points_mode) + CreditWidth'(point_pop);
      pushed_q <= pushed_q + 16'(point_push);
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_n) !(point_push && points_full))
  else $error("%m: span point queue overrun");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      span_valid_i && span_ready_o |-> span_i.count != '0 && span_i.count <= 16'd16384)
  else $error("%m: span of %0d points", span_i.count);

  assert property (@(posedge clk_i) disable iff (!rst_n)
      point_push |-> point_in.last == (pushed_q + 16'd1 == 16'(count_q)))
  else $error("%m: last flag off the final span point");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      point_valid_o && !point_ready_i && !stop |=> point_valid_o && $stable(
      point_o
  ))
  else $error("%m: span point dropped or changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      span_done_o && !abort_q && !span_req_q.to_scratch |-> pushed_q == 16'(count_q))
  else $error("%m: span done after %0d of %0d points", pushed_q, count_q);

  // The point queue is flushed for as long as the stop holds, so its register must stay empty.
  assert property (@(posedge clk_i) disable iff (!rst_n) stop |=> !point_valid_o)
  else $error("%m: span point offered after an abort");

  assert property (@(posedge clk_i) disable iff (!rst_n) points_mode |-> wr_req_o.aw_valid == 1'b0)
  else $error("%m: scratch write during a streamed span");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      span_mode_q && span_req_q.to_scratch |-> !point_valid_o && !point_push)
  else $error("%m: point from a span written to scratch");

  // Group bursts of 256 bytes start at base + 256 g + h stride, so both must be multiples of
  // 256 to keep every burst inside a 4 KB line.
  assert property (@(posedge clk_i) disable iff (!rst_n)
      span_valid_i && span_ready_o && span_i.to_scratch |->
      span_i.base[7:0] == '0 && span_i.stride[7:0] == '0)
  else $error("%m: span array at %h with stride %h", span_i.base, span_i.stride);

  assert property (@(posedge clk_i) disable iff (!rst_n)
      span_done_o && span_req_q.to_scratch |-> fetch_idle && store_idle && !core_busy)
  else $error("%m: span done with traffic outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      !done_valid_o || (fetch_idle && store_idle && !core_busy))
  else $error("%m: block done with traffic outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_n) !(cmd_valid_i && cmd_ready_o && abort_i))
  else $error("%m: command taken during an abort");

  // Frame indices stay below 2^47 for over eleven years at the highest fb, so a set top bit is
  // a read that wrapped below frame 0. Its fetch would wait on the committed pointer for ever.
  assert property (@(posedge clk_i) disable iff (!rst_n) start |-> !first_frame_q[FrameIdxWidth-1])
  else $error("%m: read starts below frame 0 at frame %0d", $signed(first_frame_q));

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_n)
      state_q == StRun && !span_mode_q |-> array_base_q == job_i.scratch_base
                           + addr_t'(eu_off_rs(
      job_i.mode, cmd_q.slot, 3'd0
  )) && stride_q == eu_rs_stride(
      job_i.mode
  ))
  else $error("%m: scratch layout differs from the package");
`endif

endmodule
