// Window reader, candidate rotation, guard fold and FFT input of the CFO stage.
module eu_cfo_feed #(
    parameter eu_pkg::eu_cfg_t Cfg = eu_pkg::EuCfgDefault,
    parameter type mem_req_t = eu_pkg::eu_mem_req_t,
    parameter type mem_rsp_t = eu_pkg::eu_mem_rsp_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  eu_pkg::eu_mode_t                      mode_i,
    input  eu_pkg::addr_t     [eu_pkg::NumCh-1:0] rs_base_i,
    input  logic                                  drain_i,
    input  logic                                  flush_i,
    input  logic                                  eval_valid_i,
    output logic                                  eval_ready_o,
    input  eu_cfo_pkg::eval_t                     eval_i,
    output mem_req_t                              rd_req_o,
    input  mem_rsp_t                              rd_rsp_i,
    output logic                                  cmd_valid_o,
    output logic              [              3:0] cmd_log2n_o,
    input  logic                                  cmd_ready_i,
    output logic                                  in_valid_o,
    output eu_pkg::cplx18_t                       in_data_o,
    input  logic                                  in_ready_i,
    output logic                                  granted_o,
    output logic                                  rd_error_o,
    output logic                                  quiet_o
);

  import eu_pkg::*;
  import eu_cfo_pkg::*;

  localparam int unsigned BeatDepth = 32;
  localparam int unsigned ZDepth = 32;
  localparam int unsigned DescDepth = 4;
  localparam int unsigned ChunkWidth = IndexWidth - 6;
  localparam int unsigned LevelWidth = 7;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [LevelWidth-1:0] level_t;

  // One read burst and the samples it carries.
  typedef struct packed {
    offset_t    offset;
    index_t     start;
    logic [3:0] len;
    logic       tail;
  } burst_t;

  typedef struct packed {
    logic       tail;
    logic       fold;
    logic [5:0] pos;
    logic       last;
  } tag_t;

  typedef struct packed {
    cplx18_t point;
    logic    last;
  } zpoint_t;

  // MODE
  // The mode holds for the whole job, and the first burst waits for the address table,
  // so the window sizes are registered and may lag the mode by a few cycles.
  index_t                  points_q;
  index_t                  guard_q;
  index_t                  window_q;
  logic                    cp_q;
  index_t                  points_end_q;  // N - 1
  index_t                  window_end_q;  // N + L_g - 1
  logic   [ChunkWidth-1:0] last_chunk_q;
  logic   [           4:0] phase_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      points_q      <= '0;
      guard_q       <= '0;
      window_q      <= '0;
      cp_q          <= 1'b0;
      points_end_q  <= '0;
      window_end_q  <= '0;
      last_chunk_q  <= '0;
      phase_shift_q <= '0;
    end else begin
      points_q      <= index_t'(1) << mode_i.n_log2;
      guard_q       <= index_t'(mode_i.lg);
      window_q      <= points_q + guard_q;
      cp_q          <= mode_i.cp_mode;
      points_end_q  <= points_q - 1'b1;
      window_end_q  <= window_q - 1'b1;
      last_chunk_q  <= cp_q ? ChunkWidth'(window_end_q >> 6) : ChunkWidth'((points_q >> 6) - 1'b1);
      phase_shift_q <= 5'd24 - 5'(mode_i.n_log2);
    end
  end

  // EVALUATION QUEUE
  logic  eval_full;
  logic  eval_empty;
  logic  eval_pop;
  eval_t eval_head;

  eu_fifo #(
      .Width($bits(eval_t)),
      .Depth(2)
  ) u_eval_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (eval_valid_i && !eval_full),
      .data_i (eval_i),
      .full_o (eval_full),
      .pop_i  (eval_pop),
      .data_o (eval_head),
      .empty_o(eval_empty),
      .count_o()
  );

  assign eval_ready_o = !eval_full;

  // BURST WALKER
  // Each burst is registered a cycle after the walker reaches its chunk, so AR and its
  // credit check start from flops. Bursts leave at most every other cycle, which is
  // well ahead of the 64 cycles that a burst of 16 beats takes to unpack.
  logic                    walk_active_q;
  logic   [ChunkWidth-1:0] chunk_q;
  logic                    tail_phase_q;
  addr_t                   rs_base_q;
  index_t                  chunk_start;
  index_t                  burst_start;
  index_t                  burst_end;
  index_t                  burst_limit;
  logic                    burst_is_last;
  burst_t                  burst;
  logic                    burst_valid_q;
  burst_t                  burst_q;
  logic                    burst_last_q;
  addr_t                   burst_addr_q;
  logic                    ar_fire;
  logic                    ar_hold_q;
  level_t                  reserved_q;
  logic   [  LevelWidth:0] outstanding_q;
  logic                    desc_full;
  logic                    credit_ok;

  assign chunk_start = index_t'(chunk_q) << 6;

  always_comb begin
    if (!cp_q && tail_phase_q) begin
      burst_start = points_q + chunk_start;
      burst_limit = window_end_q;
    end else if (cp_q) begin
      burst_start = chunk_start;
      burst_limit = window_end_q;
    end else begin
      burst_start = chunk_start;
      burst_limit = points_end_q;
    end
    burst_end = (burst_start + 63 < burst_limit) ? burst_start + 63 : burst_limit;
  end

  assign burst.offset = eval_head.offset;
  assign burst.start = burst_start;
  assign burst.len = 4'((burst_end - burst_start) >> 2);
  assign burst.tail = !cp_q && tail_phase_q;
  assign burst_is_last = (chunk_q == last_chunk_q) && !(!cp_q && tail_phase_q);

  assign credit_ok = (32'(reserved_q) + 32'(burst_q.len) + 1 <= BeatDepth) && !desc_full;
  assign rd_req_o.ar_valid = walk_active_q && burst_valid_q
                             && (ar_hold_q || (!drain_i && credit_ok));
  assign ar_fire = rd_req_o.ar_valid && rd_rsp_i.ar_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      chunk_q       <= '0;
      tail_phase_q  <= 1'b0;
      rs_base_q     <= '0;
      ar_hold_q     <= 1'b0;
      burst_valid_q <= 1'b0;
      burst_q       <= '0;
      burst_last_q  <= 1'b0;
      burst_addr_q  <= '0;
    end else if (flush_i) begin
      walk_active_q <= 1'b0;
      ar_hold_q     <= 1'b0;
      burst_valid_q <= 1'b0;
    end else begin
      ar_hold_q <= rd_req_o.ar_valid && !rd_rsp_i.ar_ready;

      // Next burst
      if (!walk_active_q || ar_fire) begin
        burst_valid_q <= 1'b0;
      end else if (!burst_valid_q) begin
        burst_valid_q <= 1'b1;
        burst_q       <= burst;
        burst_last_q  <= burst_is_last;
        burst_addr_q  <= rs_base_q + addr_t'({burst_start, 2'b00});
      end

      // Chunk order
      if (!walk_active_q) begin
        if (!eval_empty && !drain_i) begin
          walk_active_q <= 1'b1;
          rs_base_q     <= rs_base_i[eval_head.ch];
          chunk_q       <= cp_q ? ChunkWidth'(guard_q >> 6) : '0;
          tail_phase_q  <= !cp_q && (guard_q != 0);
        end
      end else if (ar_fire) begin
        if (burst_last_q) begin
          walk_active_q <= 1'b0;
        end else if (!cp_q && tail_phase_q) begin
          tail_phase_q <= 1'b0;
        end else begin
          chunk_q      <= chunk_q + 1'b1;
          tail_phase_q <= !cp_q && ((chunk_start + 64) < guard_q);
        end
      end
    end
  end

  assign eval_pop = walk_active_q && ar_fire && burst_last_q;

  assign rd_req_o.ar_addr = burst_addr_q;
  assign rd_req_o.ar_len = burst_q.len;
  assign rd_req_o.r_ready = 1'b1;
  assign rd_req_o.aw_valid = 1'b0;
  assign rd_req_o.aw_addr = '0;
  assign rd_req_o.aw_len = '0;
  assign rd_req_o.w_valid = 1'b0;
  assign rd_req_o.w_data = '0;
  assign rd_req_o.w_strb = '0;
  assign rd_req_o.w_last = 1'b0;
  assign rd_req_o.b_ready = 1'b1;

  // READ DATA
  logic   desc_empty;
  logic   desc_pop;
  burst_t desc_head;
  logic   beat_empty;
  logic   beat_pop;
  data_t  beat_head;

  eu_fifo #(
      .Width($bits(burst_t)),
      .Depth(DescDepth)
  ) u_desc_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (ar_fire),
      .data_i (burst_q),
      .full_o (desc_full),
      .pop_i  (desc_pop),
      .data_o (desc_head),
      .empty_o(desc_empty),
      .count_o()
  );

  eu_fifo #(
      .Width (DataWidth),
      .Depth (BeatDepth),
      .UseRam(1'b1)
  ) u_beat_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (rd_rsp_i.r_valid),
      .data_i (rd_rsp_i.r_data),
      .full_o (),
      .pop_i  (beat_pop),
      .data_o (beat_head),
      .empty_o(beat_empty),
      .count_o()
  );

  assign rd_error_o = rd_rsp_i.r_valid && (rd_rsp_i.r_resp != 2'b00);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q    <= '0;
      outstanding_q <= '0;
    end else if (flush_i) begin
      reserved_q    <= '0;
      outstanding_q <= '0;
    end else begin
      reserved_q <= reserved_q + (ar_fire ? level_t'(rd_req_o.ar_len) + 1'b1 : '0)
                    - level_t'(beat_pop);
      outstanding_q <= outstanding_q + (ar_fire ? (LevelWidth + 1)'(rd_req_o.ar_len) + 1'b1 : '0)
                       - (LevelWidth + 1)'(rd_rsp_i.r_valid);
    end
  end

  // SAMPLE UNPACKER
  logic    [1:0] sample_q;
  logic    [3:0] beat_q;
  index_t        sample_index;
  logic          sample_keep;
  logic          sample_step;
  logic          sample_emit;
  level_t        head_inflight_q;
  level_t        all_inflight_q;
  level_t        z_count;
  cplx16_t       sample;
  index_t        keep_low;
  index_t        keep_high;

  assign sample_index = desc_head.start + index_t'({beat_q, sample_q});
  assign keep_low     = cp_q ? guard_q : (desc_head.tail ? points_q : '0);
  assign keep_high    = (cp_q || desc_head.tail) ? window_q : points_q;
  assign sample_keep  = (sample_index >= keep_low) && (sample_index < keep_high);
  // Scratch words hold I in the low half, the reverse of cplx16_t.
  assign sample.re    = beat_head[32*sample_q+:16];
  assign sample.im    = beat_head[32*sample_q+16+:16];

  always_comb begin
    sample_step = 1'b0;
    if (!desc_empty && !beat_empty) begin
      if (drain_i || !sample_keep || desc_head.tail) begin
        sample_step = 1'b1;
      end else begin
        sample_step = (32'(head_inflight_q) + 32'(z_count) < ZDepth);
      end
    end
  end

  assign sample_emit = sample_step && sample_keep && !drain_i;
  assign beat_pop    = sample_step && (sample_q == 2'd3);
  assign desc_pop    = beat_pop && (beat_q == desc_head.len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      beat_q   <= '0;
    end else if (flush_i) begin
      sample_q <= '0;
      beat_q   <= '0;
    end else if (sample_step) begin
      sample_q <= sample_q + 1'b1;
      if (beat_pop) begin
        beat_q <= desc_pop ? '0 : beat_q + 1'b1;
      end
    end
  end

  // PHASE OF EACH SAMPLE
  // The rotation is exp(-j 2 pi e m / (256 N)), so the phase in 0.32 cycles
  // is -(m e) << (24 - n_log2), exact for every legal N.
  logic                                   stage1_valid_q;
  logic                                   stage2_valid_q;
  cplx16_t                                stage1_sample_q;
  cplx16_t                                stage2_sample_q;
  tag_t                                   stage1_tag_q;
  tag_t                                   stage2_tag_q;
  index_t                                 stage1_index_q;
  offset_t                                stage1_offset_q;
  logic signed [IndexWidth+OffsetWidth:0] stage2_product_q;
  logic                                   stage3_valid_q;
  cplx16_t                                stage3_sample_q;
  tag_t                                   stage3_tag_q;
  logic        [                    31:0] stage3_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= sample_emit;
      stage2_valid_q <= stage1_valid_q;
      stage3_valid_q <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stage1_sample_q   <= sample;
    stage1_index_q    <= sample_index;
    stage1_offset_q   <= desc_head.offset;
    stage1_tag_q.tail <= desc_head.tail;
    stage1_tag_q.fold <= !cp_q && !desc_head.tail && (sample_index < guard_q);
    stage1_tag_q.pos  <= sample_index[5:0];
    stage1_tag_q.last <= !desc_head.tail && (sample_index == (cp_q ? window_end_q : points_end_q));

    stage2_sample_q   <= stage1_sample_q;
    stage2_tag_q      <= stage1_tag_q;
    stage2_product_q  <= $signed({1'b0, stage1_index_q}) * stage1_offset_q;

    stage3_sample_q   <= stage2_sample_q;
    stage3_tag_q      <= stage2_tag_q;
    stage3_phase_q    <= 32'(-(32'(stage2_product_q) << phase_shift_q));
  end

  // ROTATION
  logic                           rot_valid;
  logic signed [FftDataWidth-1:0] rot_x;
  logic signed [FftDataWidth-1:0] rot_y;
  tag_t                           rot_tag;

  eu_cordic #(
      .Width(FftDataWidth),
      .tag_t(tag_t)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(stage3_valid_q),
      .x_i    (FftDataWidth'(stage3_sample_q.re)),
      .y_i    (FftDataWidth'(stage3_sample_q.im)),
      .phase_i(stage3_phase_q),
      .tag_i  (stage3_tag_q),
      .valid_o(rot_valid),
      .x_o    (rot_x),
      .y_o    (rot_y),
      .tag_o  (rot_tag)
  );

  // GUARD FOLD
  // A ZP tail burst always reaches the rotator ahead of the head burst of its chunk, so the tail
  // buffer holds v[m + N] when v[m] arrives. The head sample waits one register for the buffer's
  // read, and the in-flight counts include that register.
  logic                           fold_valid_q;
  logic                           fold_tail_q;
  logic                           fold_add_q;
  logic                           fold_last_q;
  logic signed [FftDataWidth-1:0] fold_x_q;
  logic signed [FftDataWidth-1:0] fold_y_q;
  cplx18_t                        tail_wdata;
  cplx18_t                        tail_rdata;
  cplx18_t                        fold_term;
  zpoint_t                        zpoint;
  logic                           z_push;
  logic                           z_full;
  logic                           z_empty;
  logic                           z_pop;
  zpoint_t                        z_head;

  assign tail_wdata = '{re: rot_x, im: rot_y};

  eu_ram_1r1w #(
      .Depth(64),
      .Width($bits(cplx18_t))
  ) u_tail (
      .clk_i  (clk_i),
      .we_i   (rot_valid && rot_tag.tail),
      .waddr_i(rot_tag.pos),
      .wdata_i(tail_wdata),
      .re_i   (rot_valid && rot_tag.fold),
      .raddr_i(rot_tag.pos),
      .rdata_o(tail_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid_q <= 1'b0;
    end else begin
      fold_valid_q <= rot_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    fold_tail_q <= rot_tag.tail;
    fold_add_q <= rot_tag.fold;
    fold_last_q <= rot_tag.last;
    fold_x_q <= rot_x;
    fold_y_q <= rot_y;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_inflight_q <= '0;
      all_inflight_q  <= '0;
    end else begin
      head_inflight_q <= head_inflight_q + level_t'(sample_emit && !desc_head.tail)
                         - level_t'(fold_valid_q && !fold_tail_q);
      all_inflight_q <= all_inflight_q + level_t'(sample_emit) - level_t'(fold_valid_q);
    end
  end

  assign fold_term       = fold_add_q ? tail_rdata : '0;
  assign zpoint.point.re = fold_x_q + fold_term.re;
  assign zpoint.point.im = fold_y_q + fold_term.im;
  assign zpoint.last     = fold_last_q;
  assign z_push          = fold_valid_q && !fold_tail_q && !drain_i;

  eu_fifo #(
      .Width ($bits(zpoint_t)),
      .Depth (ZDepth),
      .UseRam(1'b1)
  ) u_z_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (z_push),
      .data_i (zpoint),
      .full_o (z_full),
      .pop_i  (z_pop),
      .data_o (z_head),
      .empty_o(z_empty),
      .count_o(z_count[5:0])
  );

  assign z_count[LevelWidth-1] = 1'b0;

  // FFT INPUT
  // An abort in mid-load completes the granted transform with zeros, because
  // the engine is shared and waits for exactly N points.
  logic   cmd_pending_q;
  logic   granted_q;
  index_t in_count_q;
  logic   in_fire;

  assign cmd_valid_o = cmd_pending_q;
  assign cmd_log2n_o = mode_i.n_log2;
  assign in_valid_o  = granted_q && (drain_i || !z_empty);
  assign in_data_o   = drain_i ? '0 : z_head.point;
  assign in_fire     = in_valid_o && in_ready_i;
  assign z_pop       = in_fire && !drain_i;
  assign granted_o   = cmd_valid_o && cmd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_pending_q <= 1'b0;
      granted_q     <= 1'b0;
      in_count_q    <= '0;
    end else begin
      if (cmd_pending_q) begin
        if (cmd_ready_i) begin
          cmd_pending_q <= 1'b0;
          granted_q     <= 1'b1;
          in_count_q    <= '0;
        end
      end else if (!granted_q && !z_empty && !drain_i && !flush_i) begin
        cmd_pending_q <= 1'b1;
      end
      if (in_fire) begin
        in_count_q <= in_count_q + 1'b1;
        if (in_count_q == points_end_q) begin
          granted_q <= 1'b0;
        end
      end
    end
  end

  assign quiet_o = (outstanding_q == '0) && !rd_req_o.ar_valid && (all_inflight_q == '0)
                   && !stage1_valid_q && !stage2_valid_q && !stage3_valid_q && !cmd_pending_q
                   && !granted_q;

  // ASSERTIONS
  a_last_point :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(z_pop && (z_head.last != (in_count_q == points_end_q))))
  else $error("eu_cfo_feed: FFT input count and window end disagree");

  a_tail_not_folded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rot_valid && rot_tag.tail && rot_tag.fold))
  else $error("eu_cfo_feed: ZP tail sample marked for a fold");

  a_z_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(z_push && z_full))
  else $error("eu_cfo_feed: z FIFO overflow");

  a_beat_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(32'(reserved_q) > BeatDepth))
  else $error("eu_cfo_feed: read beats over the reserved room");

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ar_hold_q && !rd_req_o.ar_valid))
  else $error("eu_cfo_feed: AR dropped before its handshake");

endmodule
