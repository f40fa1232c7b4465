// MMSE combiner and max-log demapper of the packet half.
module eu_combiner
  import eu_pkg::*;
  import eu_comb_pkg::*;
#(
    parameter eu_cfg_t     Cfg       = EuCfgDefault,
    parameter type         mem_req_t = eu_mem_req_t,
    parameter type         mem_rsp_t = eu_mem_rsp_t,
    parameter int unsigned LlrDepth  = 64,            // bins of LLRs between demapper and packer
    parameter int unsigned SnapDepth = 64             // equalized symbols waiting for the DMA
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  eu_job_t              job_i,
    input  logic                 abort_i,
    input  logic                 cmd_valid_i,
    output logic                 cmd_ready_o,
    input  eu_blk_cmd_t          cmd_i,
    output logic                 done_valid_o,
    output eu_blk_done_t         done_o,
    output eu_map_req_t          map_req_o,
    input  eu_map_rsp_t          map_rsp_i,
    output eu_llr_beat_t         llr_o,
    input  logic                 llr_ready_i,
    output logic                 stats_valid_o,
    output eu_blk_stats_t        stats_o,
    input  logic                 stats_ready_i,
    output logic                 snap_valid_o,
    output logic          [63:0] snap_data_o,
    input  logic                 snap_ready_i,
    output mem_req_t             rd_req_o,
    input  mem_rsp_t             rd_rsp_i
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

  localparam int unsigned NumSlots = 16;  // Y and H burst pairs held on chip
  localparam int unsigned SlotBeats = 8;  // beats of a Y or H burst
  localparam int unsigned ChWidth = $clog2(NumCh);
  localparam int unsigned BinWidth = Cfg.FftMaxLog2 + 1;
  localparam int unsigned MapDepth = 8;  // covers the five-cycle loop from request to pop
  localparam int unsigned FlightWidth = $clog2(LlrDepth + 1);
  localparam int unsigned ChunkLog2 = $clog2(SlotBeats) + 2;  // four bins a beat
  localparam int unsigned BufBits = $clog2(NumSlots) + $clog2(SlotBeats);

  typedef enum logic [3:0] {
    StIdle,
    StInfo,
    StWeights,
    StRun,
    StDrain,
    StFold,
    StNorm,
    StStats,
    StWait,
    StAbort,
    StDone
  } state_e;

  state_e                       state_q;
  eu_blk_cmd_t                  cmd_q;
  logic                         accept;
  logic                         flush;
  logic                         abort_idle;

  // CHANNEL LIST
  logic        [NumCh-1:0][2:0] chan_list_q;
  logic        [      3:0]      chan_count_q;
  logic        [      3:0]      chan_steps_q;  // channel steps per data bin, at least one

  always_ff @(posedge clk_i) begin
    if (accept) begin
      logic [3:0] count;
      count = '0;
      chan_list_q <= '0;
      for (int c = 0; c < NumCh; c++) begin
        if (cmd_i.chan_mask[c]) begin
          chan_list_q[count[ChWidth-1:0]] <= 3'(c);
          count = count + 1'b1;
        end
      end
      chan_count_q <= count;
      chan_steps_q <= (count == '0) ? 4'd1 : count;
    end
  end

  // BLOCK ADDRESSES
  addr_t                info_addr_q;
  addr_t                y_base_q;
  addr_t                h_base_q;
  logic  [        15:0] pair_count_q;
  logic  [BinWidth-1:0] bin_count;

  assign bin_count = BinWidth'(1) << job_i.mode.n_log2;

  // The layout is rebuilt from shifts of the mode fields, because the package functions
  // multiply by strides that synthesis cannot see are powers of two.
  logic [31:0] rs_stride_q;
  logic [31:0] array_stride_q;
  logic [31:0] pilot_stride_q;
  logic        info_start_q;
  logic [31:0] slot_offset;
  logic [31:0] y_offset;
  logic [31:0] h_offset;

  assign slot_offset = cmd_q.slot ? array_stride_q << 3 : '0;
  assign y_offset = ScratchInfoBytes + (rs_stride_q << 4) + slot_offset;
  assign h_offset    = ScratchInfoBytes + ((rs_stride_q + array_stride_q + pilot_stride_q) << 4)
                       + slot_offset;

  always_ff @(posedge clk_i) begin
    rs_stride_q    <= eu_align256(((32'd1 << job_i.mode.n_log2) + 32'(job_i.mode.lg)) << 2);
    array_stride_q <= 32'd1 << (job_i.mode.n_log2 + 4'd2);
    pilot_stride_q <= eu_align256(32'(job_i.mode.pilot_count) << 2);
    pair_count_q   <= 16'(chan_count_q) << (job_i.mode.n_log2 - 4'(ChunkLog2));
    if (info_start_q) begin
      info_addr_q <= job_i.scratch_base + addr_t'(eu_off_info(cmd_q.slot));
      y_base_q    <= job_i.scratch_base + addr_t'(y_offset);
      h_base_q    <= job_i.scratch_base + addr_t'(h_offset);
    end
  end

  // BLOCK SEQUENCE
  logic fetch_idle;
  logic info_done;
  logic weights_done;
  logic weights_busy_q;
  logic consume_done_q;
  logic [FlightWidth-1:0] in_flight_q;
  logic drained;
  logic outputs_clear;
  logic out_idle;
  logic stats_valid_q;

  assign accept = cmd_valid_i && cmd_ready_o;
  assign cmd_ready_o = (state_q == StIdle);
  assign drained = fetch_idle && in_flight_q == '0 && !weights_busy_q;
  assign outputs_clear = out_idle && !stats_valid_q;
  assign abort_idle = abort_i && state_q == StIdle && !cmd_valid_i;
  assign flush = abort_idle || (state_q == StAbort && drained);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (accept) state_q <= abort_i ? StAbort : StInfo;
        end
        StInfo: begin
          if (abort_i) state_q <= StAbort;
          else if (info_done) state_q <= StWeights;
        end
        StWeights: begin
          if (abort_i) state_q <= StAbort;
          else if (weights_done) state_q <= StRun;
        end
        StRun: begin
          if (abort_i) state_q <= StAbort;
          else if (consume_done_q) state_q <= StDrain;
        end
        StDrain: begin
          if (abort_i) state_q <= StAbort;
          else if (drained) state_q <= StFold;
        end
        StFold:  state_q <= abort_i ? StAbort : StNorm;
        StNorm:  state_q <= abort_i ? StAbort : StStats;
        StStats: state_q <= abort_i ? StAbort : StWait;
        StWait: begin
          if (abort_i) state_q <= StAbort;
          else if (outputs_clear) state_q <= StDone;
        end
        StAbort: begin
          if (drained) state_q <= StDone;
        end
        StDone:  state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) cmd_q <= cmd_i;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      info_start_q <= 1'b0;
    end else begin
      info_start_q <= accept && !abort_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      weights_busy_q <= 1'b0;
    end else if (state_q == StInfo && info_done && !abort_i) begin
      weights_busy_q <= 1'b1;
    end else if (weights_done) begin
      weights_busy_q <= 1'b0;
    end
  end

  // DONE
  logic axi_error;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_o <= 1'b0;
    end else begin
      done_valid_o <= (state_q == StDone);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StDone) begin
      done_o.tag       <= cmd_q.tag;
      done_o.blk       <= cmd_q.blk;
      done_o.slot      <= cmd_q.slot;
      done_o.axi_error <= axi_error;
    end
  end

  // SCRATCH READS
  logic        [       15:0]       pairs_done;
  logic        [       15:0]       pair_base_q;
  logic signed [  NumCh-1:0][ 7:0] y_exp;
  logic signed [  NumCh-1:0][ 7:0] h_exp;
  logic signed [  NumCh-1:0][ 7:0] cfo_index;
  logic signed [  NumCh-1:0][15:0] cfo_offset;
  ch_mask_t                        mismatch;
  eu_float_t   [  NumCh-1:0]       noise;
  logic        [  NumCh-1:0][ 5:0] paths;
  logic                            buf_re;
  logic        [BufBits-1:0]       buf_addr;
  data_t                           y_data;
  data_t                           h_data;
  logic                            fetch_run;

  assign fetch_run = (state_q == StInfo || state_q == StWeights || state_q == StRun);

  eu_comb_fetch #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t),
      .NumSlots (NumSlots),
      .SlotBeats(SlotBeats)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (accept),
      .info_start_i(info_start_q),
      .info_addr_i (info_addr_q),
      .run_i       (fetch_run),
      .stop_i      (abort_i || state_q == StAbort),
      .y_base_i    (y_base_q),
      .h_base_i    (h_base_q),
      .chan_shift_i(5'(job_i.mode.n_log2) + 5'd2),
      .chan_list_i (chan_list_q),
      .chan_count_i(chan_count_q),
      .pair_count_i(pair_count_q),
      .pair_limit_i(pair_base_q + 16'(NumSlots)),
      .pairs_done_o(pairs_done),
      .info_done_o (info_done),
      .idle_o      (fetch_idle),
      .error_o     (axi_error),
      .y_exp_o     (y_exp),
      .cfo_index_o (cfo_index),
      .cfo_offset_o(cfo_offset),
      .mismatch_o  (mismatch),
      .noise_o     (noise),
      .h_exp_o     (h_exp),
      .paths_o     (paths),
      .buf_re_i    (buf_re),
      .buf_addr_i  (buf_addr),
      .y_data_o    (y_data),
      .h_data_o    (h_data),
      .rd_req_o    (rd_req_o),
      .rd_rsp_i    (rd_rsp_i)
  );

  // BLOCK WEIGHTS
  weight_t   [NumCh-1:0]       num_weight;
  weight_t   [NumCh-1:0]       den_weight;
  bexp_t                       ratio_exp;
  bexp_t                       den_exp;
  eu_float_t                   gain;
  eu_float_t                   inv_scale;
  logic      [NumCh-1:0][15:0] noise_log;
  logic                        noise_req;
  logic      [     23:0]       noise_mant;
  logic      [      2:0]       noise_tag;
  logic                        noise_recip_valid;
  logic      [     19:0]       noise_recip_mant;
  logic      [      5:0]       noise_recip_shift;
  logic      [      2:0]       noise_recip_tag;

  eu_comb_weights u_weights (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .start_i      (state_q == StInfo && info_done && !abort_i),
      .chan_mask_i  (cmd_q.chan_mask),
      .y_exp_i      (y_exp),
      .h_exp_i      (h_exp),
      .noise_i      (noise),
      .modulation_i (job_i.mode.modulation),
      .llr_gain_i   (job_i.mode.llr_gain),
      .done_o       (weights_done),
      .num_weight_o (num_weight),
      .den_weight_o (den_weight),
      .ratio_exp_o  (ratio_exp),
      .den_exp_o    (den_exp),
      .gain_o       (gain),
      .inv_scale_o  (inv_scale),
      .noise_log_o  (noise_log),
      .recip_req_o  (noise_req),
      .recip_x_o    (noise_mant),
      .recip_tag_o  (noise_tag),
      .recip_valid_i(noise_recip_valid),
      .recip_mant_i (noise_recip_mant),
      .recip_shift_i(noise_recip_shift),
      .recip_tag_i  (noise_recip_tag)
  );

  // MAP PREFETCH
  // The request leaves from a flop and the entry is taken into a flop, so an entry reaches the
  // queue three cycles after the request is decided. Requests in that window count as pending.
  logic        [BinWidth-1:0] map_index_q;
  logic        [         2:0] map_pending_q;
  logic                       map_request;
  eu_map_req_t                map_req_q;
  logic                       map_wait_q;  // the map answers in this cycle
  eu_map_rsp_t                map_rsp_q;
  logic                       map_empty;
  logic                       map_pop;
  map_entry_t                 map_head;
  logic        [         3:0] map_count;

  assign map_request = fetch_run && !abort_i && map_index_q < bin_count
                       && (32'(map_count) + 32'(map_pending_q) < MapDepth);
  assign map_req_o = map_req_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      map_index_q   <= '0;
      map_pending_q <= '0;
      map_req_q     <= '0;
      map_wait_q    <= 1'b0;
      map_rsp_q     <= '0;
    end else begin
      map_req_q       <= '0;
      map_req_q.valid <= map_request;
      map_req_q.bank  <= job_i.mode.map_bank;
      map_req_q.index <= map_index_q[12:0];
      map_wait_q      <= map_req_q.valid;
      map_rsp_q       <= map_rsp_i;
      if (accept) begin
        map_index_q   <= '0;
        map_pending_q <= '0;
      end else begin
        if (map_request) map_index_q <= map_index_q + 1'b1;
        map_pending_q <= map_pending_q + 3'(map_request) - 3'(map_rsp_q.valid);
      end
    end
  end

  eu_fifo #(
      .Width($bits(map_entry_t)),
      .Depth(MapDepth)
  ) u_map_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .flush_i(accept || flush),
      .push_i (map_rsp_q.valid),
      .data_i (map_rsp_q.entry),
      .full_o (),
      .pop_i  (map_pop),
      .data_o (map_head),
      .empty_o(map_empty),
      .count_o(map_count)
  );

  // BIN SEQUENCE
  // Every active channel of a data bin takes one cycle, any other bin one cycle in all.
  logic [           BinWidth-1:0] bin_q;
  logic [                    3:0] step_q;
  logic                           step_ok;
  logic                           chunk_ok;
  logic                           credit_ok;
  logic                           is_data;
  logic                           issue;
  logic                           bin_end;
  logic                           llr_push;
  logic [ $clog2(LlrDepth+1)-1:0] llr_count;
  logic [$clog2(SnapDepth+1)-1:0] snap_count;
  logic                           snap_enable;

  assign snap_enable = job_i.mode.snap_enable;
  assign chunk_ok = 17'(pairs_done) >= 17'(pair_base_q) + 17'(chan_count_q);
  assign credit_ok = (32'(llr_count) + 32'(in_flight_q) < LlrDepth)
                     && (!snap_enable || 32'(snap_count) + 32'(in_flight_q) < SnapDepth);
  // A bin already started runs to its last channel after an abort, so its sums leave the pipeline.
  assign step_ok   = ((state_q == StRun && !abort_i) || step_q != '0) && !consume_done_q
                     && !map_empty
                     && chunk_ok;
  assign is_data = map_head.kind == MapData;
  assign issue = step_ok && is_data && (step_q != '0 || credit_ok);
  assign bin_end = (step_ok && !is_data) || (issue && step_q == chan_steps_q - 1'b1);
  assign map_pop = bin_end;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      bin_q          <= '0;
      step_q         <= '0;
      pair_base_q    <= '0;
      consume_done_q <= 1'b0;
    end else if (accept) begin
      bin_q          <= '0;
      step_q         <= '0;
      pair_base_q    <= '0;
      consume_done_q <= 1'b0;
    end else begin
      if (issue) begin
        step_q <= (step_q == chan_steps_q - 1'b1) ? '0 : step_q + 1'b1;
      end
      if (bin_end) begin
        bin_q <= bin_q + 1'b1;
        if (bin_q[ChunkLog2-1:0] == '1) pair_base_q <= pair_base_q + 16'(chan_count_q);
        if (bin_q == bin_count - 1'b1) consume_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + FlightWidth'(issue && step_q == '0) - FlightWidth'(llr_push);
    end
  end

  assign buf_re   = issue;
  assign buf_addr = {pair_base_q[3:0] + step_q, bin_q[ChunkLog2-1:2]};

  // BUFFER READ AND LANE SELECT
  logic       read_valid_q;
  logic [1:0] read_lane_q;
  logic [2:0] read_chan_q;
  logic       read_first_q;
  logic       read_last_q;
  logic       read_blank_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    read_lane_q  <= bin_q[1:0];
    read_chan_q  <= chan_list_q[step_q[ChWidth-1:0]];
    read_first_q <= (step_q == '0);
    read_last_q  <= (step_q == chan_steps_q - 1'b1);
    read_blank_q <= (chan_count_q == '0);
  end

  logic mac_valid_q;
  logic mac_first_q;
  logic mac_last_q;
  logic signed [SampleWidth-1:0] y_re_q, y_im_q, h_re_q, h_im_q;
  weight_t num_weight_q, den_weight_q;
  logic [31:0] y_word;
  logic [31:0] h_word;

  assign y_word = y_data[32*read_lane_q+:32];
  assign h_word = h_data[32*read_lane_q+:32];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mac_valid_q <= 1'b0;
    end else begin
      mac_valid_q <= read_valid_q;
    end
  end

  // A block with no active channel still emits LLRs, all zero, from blank inputs.
  always_ff @(posedge clk_i) begin
    y_re_q       <= read_blank_q ? '0 : y_word[15:0];
    y_im_q       <= read_blank_q ? '0 : y_word[31:16];
    h_re_q       <= read_blank_q ? '0 : h_word[15:0];
    h_im_q       <= read_blank_q ? '0 : h_word[31:16];
    num_weight_q <= num_weight[read_chan_q];
    den_weight_q <= den_weight[read_chan_q];
    mac_first_q  <= read_first_q;
    mac_last_q   <= read_last_q;
  end

  // COMBINE
  logic      sums_valid;
  bin_sums_t sums;

  eu_comb_mac u_mac (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .valid_i     (mac_valid_q),
      .first_i     (mac_first_q),
      .last_i      (mac_last_q),
      .y_re_i      (y_re_q),
      .y_im_i      (y_im_q),
      .h_re_i      (h_re_q),
      .h_im_i      (h_im_q),
      .num_weight_i(num_weight_q),
      .den_weight_i(den_weight_q),
      .valid_o     (sums_valid),
      .sums_o      (sums)
  );

  // EQUALIZE
  logic eq_valid;
  eu_float_t x_re, x_im;
  ufix_t u_re, u_im;
  eu_float_t llr_scale;

  eu_comb_equalize u_equalize (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .valid_i            (sums_valid),
      .sums_i             (sums),
      .ratio_exp_i        (ratio_exp),
      .den_exp_i          (den_exp),
      .gain_i             (gain),
      .inv_scale_i        (inv_scale),
      .noise_valid_i      (noise_req),
      .noise_mant_i       (noise_mant),
      .noise_tag_i        (noise_tag),
      .noise_valid_o      (noise_recip_valid),
      .noise_recip_mant_o (noise_recip_mant),
      .noise_recip_shift_o(noise_recip_shift),
      .noise_tag_o        (noise_recip_tag),
      .valid_o            (eq_valid),
      .x_re_o             (x_re),
      .x_im_o             (x_im),
      .u_re_o             (u_re),
      .u_im_o             (u_im),
      .scale_o            (llr_scale)
  );

  // DEMAP
  logic        demap_valid;
  llr_group_t  demap_group;
  modulation_e demap_modulation_q;

  // The modulation is fixed for a job, so the demapper takes a registered copy. That keeps the
  // job queue read mux off the bit-metric paths.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      demap_modulation_q <= ModBpsk;
    end else begin
      demap_modulation_q <= job_i.mode.modulation;
    end
  end

  eu_comb_demap u_demap (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .modulation_i(demap_modulation_q),
      .valid_i     (eq_valid),
      .u_re_i      (u_re),
      .u_im_i      (u_im),
      .scale_i     (llr_scale),
      .valid_o     (demap_valid),
      .group_o     (demap_group)
  );

  // OUTPUT QUEUES

  assign llr_push = demap_valid;

  eu_comb_out #(
      .LlrDepth (LlrDepth),
      .SnapDepth(SnapDepth)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .start_i     (accept),
      .start_last_i(cmd_i.last),
      .last_i      (cmd_q.last),
      .marker_i    (state_q == StWait),
      .llr_push_i  (llr_push),
      .llr_group_i (demap_group),
      .snap_push_i (eq_valid && snap_enable),
      .snap_data_i ({x_im, x_re}),
      .llr_count_o (llr_count),
      .snap_count_o(snap_count),
      .idle_o      (out_idle),
      .llr_o       (llr_o),
      .llr_ready_i (llr_ready_i),
      .snap_valid_o(snap_valid_o),
      .snap_data_o (snap_data_o),
      .snap_ready_i(snap_ready_i)
  );

  // STATISTICS
  eu_comb_stats u_stats (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (accept),
      .flush_i      (flush),
      .sums_valid_i (sums_valid),
      .den_i        (sums.den),
      .fold_i       (state_q == StFold),
      .norm_i       (state_q == StNorm),
      .load_i       (state_q == StStats),
      .enable_i     (job_i.mode.stats_enable),
      .blk_i        (cmd_q.blk),
      .chan_mask_i  (cmd_q.chan_mask),
      .cfo_index_i  (cfo_index[chan_list_q[0]]),
      .cfo_offset_i (cfo_offset[chan_list_q[0]]),
      .mismatch_i   (mismatch),
      .paths_i      (paths),
      .noise_log_i  (noise_log),
      .den_exp_i    (den_exp),
      .stats_valid_o(stats_valid_q),
      .stats_o      (stats_o),
      .stats_ready_i(stats_ready_i)
  );

  assign stats_valid_o = stats_valid_q;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_n) !(in_flight_q == '0 && llr_push))
  else $error("%m: LLRs with no bin in flight");
  assert property (@(posedge clk_i) disable iff (!rst_n) !(issue && !is_data))
  else $error("%m: channel step on a bin that carries no data");
  assert property (@(posedge clk_i) disable iff (!rst_n) map_wait_q == map_rsp_i.valid)
  else $error("%m: map response missing or unasked");
  assert property (@(posedge clk_i) disable iff (!rst_n) !(map_rsp_q.valid && map_pending_q == '0))
  else $error("%m: map entry with no request pending");
  assert property (@(posedge clk_i) disable iff (!rst_n) !($past(
      stats_valid_o && !stats_ready_i
  ) && !$past(
      flush
  ) && !stats_valid_o))
  else $error("%m: statistics withdrawn");
  assert property (@(posedge clk_i) disable iff (!rst_n) !(done_valid_o && !$past(
      state_q == StDone
  )))
  else $error("%m: done outside its state");
`ifndef SYNTHESIS
  always_comb begin
    if (rst_n && (state_q == StWeights || state_q == StRun)) begin
      assert (y_base_q == job_i.scratch_base + addr_t'(eu_off_y(
          job_i.mode, cmd_q.slot, 3'd0
      )) && h_base_q == job_i.scratch_base + addr_t'(eu_off_h(
          job_i.mode, cmd_q.slot, 3'd0
      )) && array_stride_q == eu_y_stride(
          job_i.mode
      ))
      else $error("%m: block addresses differ from the scratch layout");
    end
  end
`endif

endmodule
