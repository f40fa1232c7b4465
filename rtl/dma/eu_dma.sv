// Descriptor ring fetch, output writers and completion write-back.
module eu_dma
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg       = EuCfgDefault,
    parameter type     mem_req_t = eu_mem_req_t,
    parameter type     mem_rsp_t = eu_mem_rsp_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic          [63:0] cycle_i,
    // descriptor ring
    input  addr_t                desc_base_i,
    input  logic          [15:0] desc_count_i,   // 0 stands for 65,536
    input  logic          [15:0] desc_tail_i,
    output logic          [15:0] desc_head_o,
    input  logic                 desc_clear_i,
    output logic                 desc_valid_o,
    output eu_desc_t             desc_o,
    input  logic                 desc_take_i,
    output logic                 desc_error_o,
    output logic                 desc_failed_o,
    // job outputs
    input  eu_job_t              job_i,
    input  logic                 job_active_i,
    input  eu_llr_beat_t         llr_i,
    output logic                 llr_ready_o,
    input  eu_cir_entry_t        cir_i,
    output logic                 cir_ready_o,
    input  logic                 stats_valid_i,
    input  eu_blk_stats_t        stats_i,
    output logic                 stats_ready_o,
    input  logic                 snap_valid_i,
    input  logic          [63:0] snap_data_i,
    output logic                 snap_ready_o,
    // completion
    input  logic                 cpl_valid_i,
    output logic                 cpl_ready_o,
    input  eu_cpl_t              cpl_i,
    output logic                 cpl_done_o,
    // memory ports
    output mem_req_t             rd_req_o,
    input  mem_rsp_t             rd_rsp_i,
    output mem_req_t             wr_req_o,
    input  mem_rsp_t             wr_rsp_i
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

  localparam int unsigned NumSources = 5;
  localparam int unsigned RespDepth = 2 * Cfg.MemOutstanding;
  localparam int unsigned FlightWidth = $clog2(RespDepth + 1);

  // Write sources, the four output streams first.
  localparam int unsigned SrcLlr = 0;
  localparam int unsigned SrcCir = 1;
  localparam int unsigned SrcStats = 2;
  localparam int unsigned SrcSnap = 3;
  localparam int unsigned SrcCpl = 4;
  localparam int unsigned NumStreams = 4;

  typedef enum logic [1:0] {
    CplIdle,
    CplDrain,
    CplIssue,
    CplWait
  } cpl_state_e;

  localparam logic [31:0] CirBytes = 32'd16;
  localparam logic [31:0] StatsBytes = 32'd64;
  localparam logic [31:0] SnapBytes = 32'd8;

  // RING INDEX
  logic [15:0] index_mask;
  logic [15:0] head_q;
  logic        wb_error_q;  // the write-back itself failed
  logic        wb_error_d;
  logic        fetch_error;
  logic        fetch_error_next;
  logic        fetch_failed;
  logic        wb_failed;
  logic        desc_error_q;
  logic        desc_failed_q;

  assign index_mask = desc_count_i - 16'd1;

  eu_dma_fetch #(
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .desc_base_i (desc_base_i),
      .index_mask_i(index_mask),
      .desc_tail_i (desc_tail_i),
      .desc_clear_i(desc_clear_i),
      .stop_i      (wb_error_q),
      .desc_valid_o(desc_valid_o),
      .desc_o      (desc_o),
      .desc_take_i (desc_take_i),
      .desc_error_o(fetch_error),
      .error_next_o(fetch_error_next),
      .rd_req_o    (rd_req_o),
      .rd_rsp_i    (rd_rsp_i)
  );

  // The error flag is registered from both next values, so it rises and falls on the same edge
  // as the fetch and write-back flags. No fetch starts while the fetch error is held, so its rise
  // marks exactly one failed fetch.
  assign fetch_failed = fetch_error_next && !fetch_error;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      desc_error_q  <= 1'b0;
      desc_failed_q <= 1'b0;
    end else begin
      desc_error_q  <= fetch_error_next || wb_error_d;
      desc_failed_q <= fetch_failed || wb_failed;
    end
  end

  assign desc_error_o  = desc_error_q;
  assign desc_failed_o = desc_failed_q;
  assign desc_head_o   = head_q;

  // ACTIVE DESCRIPTOR
  cpl_state_e        cpl_state_q;
  logic              loaded_q;
  logic              open_streams;
  logic              draining;
  logic              start;
  logic       [31:0] llr_size_q;
  logic       [31:0] cir_room_q;
  logic       [31:0] cir_size_q;
  logic       [31:0] stats_room_q;
  logic       [31:0] stats_size_q;
  logic       [31:0] snap_room_q;
  logic       [31:0] snap_size_q;
  logic              cir_en_q;
  logic              stats_en_q;
  logic              snap_en_q;
  logic              cir_overflow_q;
  logic              stats_overflow_q;
  logic              snap_overflow_q;
  logic              out_error_q;

  assign start        = desc_take_i;
  assign open_streams = loaded_q && (cpl_state_q == CplIdle);
  assign draining     = (cpl_state_q == CplDrain);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cir_en_q   <= 1'b0;
      stats_en_q <= 1'b0;
      snap_en_q  <= 1'b0;
    end else if (job_active_i) begin
      cir_en_q   <= job_i.mode.cir_enable;
      stats_en_q <= job_i.mode.stats_enable;
      snap_en_q  <= job_i.mode.snap_enable;
    end
  end

  // STREAM BUFFERS
  logic  [NumSources-1:0]      src_valid;
  addr_t [NumSources-1:0]      src_addr;
  logic  [NumSources-1:0][3:0] src_len;
  logic  [NumSources-1:0]      src_take;
  logic  [NumSources-1:0]      src_pop;
  data_t                       src_data;
  strb_t                       src_strb;
  logic  [NumStreams-1:0]      buf_push;
  data_t [NumStreams-1:0]      buf_data;
  strb_t [NumStreams-1:0]      buf_strb;
  logic  [NumStreams-1:0]      buf_full;
  logic  [NumStreams-1:0]      buf_idle;
  addr_t [NumStreams-1:0]      buf_base;
  data_t                       buf_rdata;
  strb_t                       buf_rstrb;

  assign buf_base[SrcLlr]   = desc_o.llr_addr;
  assign buf_base[SrcCir]   = desc_o.cir_addr;
  assign buf_base[SrcStats] = desc_o.stats_addr;
  assign buf_base[SrcSnap]  = desc_o.snap_addr;

  eu_dma_wram #(
      .NumStreams(NumStreams)
  ) u_wram (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .start_i      (start),
      .base_i       (buf_base),
      .flush_i      (draining),
      .push_i       (buf_push),
      .data_i       (buf_data),
      .strb_i       (buf_strb),
      .full_o       (buf_full),
      .idle_o       (buf_idle),
      .burst_valid_o(src_valid[NumStreams-1:0]),
      .burst_addr_o (src_addr[NumStreams-1:0]),
      .burst_len_o  (src_len[NumStreams-1:0]),
      .burst_take_i (src_take[NumStreams-1:0]),
      .pop_i        (src_pop[NumStreams-1:0]),
      .rdata_o      (buf_rdata),
      .rstrb_o      (buf_rstrb)
  );

  // LLR STREAM
  logic        llr_idle;
  logic [31:0] llr_offered;
  logic [31:0] llr_kept;
  logic        llr_overflow;

  eu_dma_llr u_llr (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .start_i    (start),
      .size_i     (start ? desc_o.llr_size : llr_size_q),
      .enable_i   (open_streams),
      .flush_i    (draining),
      .llr_i      (llr_i),
      .llr_ready_o(llr_ready_o),
      .push_o     (buf_push[SrcLlr]),
      .data_o     (buf_data[SrcLlr]),
      .strb_o     (buf_strb[SrcLlr]),
      .full_i     (buf_full[SrcLlr]),
      .idle_o     (llr_idle),
      .offered_o  (llr_offered),
      .kept_o     (llr_kept),
      .overflow_o (llr_overflow)
  );

  // CIR STREAM
  logic cir_accept;
  logic cir_fits;

  assign cir_ready_o = open_streams && !buf_full[SrcCir];
  assign cir_accept  = cir_i.valid && cir_ready_o;
  assign cir_fits    = cir_room_q >= CirBytes;

  assign buf_push[SrcCir] = cir_accept && cir_en_q && cir_fits;
  assign buf_strb[SrcCir] = '1;
  always_comb begin
    buf_data[SrcCir]        = '0;
    buf_data[SrcCir][31:0]  = cir_i.gain_re;
    buf_data[SrcCir][63:32] = cir_i.gain_im;
    buf_data[SrcCir][79:64] = 16'(cir_i.delay);
    buf_data[SrcCir][87:80] = 8'(cir_i.ch);
    buf_data[SrcCir][88]    = cir_i.last;
  end

  // STATISTICS STREAM
  logic        stats_accept;
  logic        stats_busy_q;
  logic  [1:0] stats_beat_q;
  data_t [3:0] stats_words_q;
  data_t [3:0] stats_words;

  assign stats_ready_o = open_streams && !stats_busy_q;
  assign stats_accept  = stats_valid_i && stats_ready_o;

  always_comb begin
    stats_words           = '0;
    stats_words[0][15:0]  = stats_i.blk;
    stats_words[0][23:16] = stats_i.cfo_index;
    stats_words[0][24]    = stats_i.map_mismatch;
    stats_words[0][47:32] = stats_i.cfo_offset;
    stats_words[0][95:64] = stats_i.post_snr;
    for (int c = 0; c < NumCh; c++) begin
      stats_words[1][8*c+:8]   = 8'(stats_i.paths[c]);
      stats_words[2][16*c+:16] = stats_i.noise[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stats_busy_q <= 1'b0;
      stats_beat_q <= '0;
    end else if (stats_accept && stats_en_q && stats_room_q >= StatsBytes) begin
      stats_busy_q <= 1'b1;
      stats_beat_q <= '0;
    end else if (stats_busy_q && !buf_full[SrcStats]) begin
      stats_beat_q <= stats_beat_q + 2'd1;
      if (stats_beat_q == 2'd3) stats_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stats_accept) stats_words_q <= stats_words;
  end

  assign buf_push[SrcStats] = stats_busy_q && !buf_full[SrcStats];
  assign buf_data[SrcStats] = stats_words_q[stats_beat_q];
  assign buf_strb[SrcStats] = '1;

  // SNAPSHOT STREAM
  logic        snap_accept;
  logic        snap_keep;
  logic        snap_half_q;
  logic [63:0] snap_low_q;
  logic        snap_flush;

  assign snap_ready_o = open_streams && !buf_full[SrcSnap];
  assign snap_accept  = snap_valid_i && snap_ready_o;
  assign snap_keep    = snap_accept && snap_en_q && (snap_room_q >= SnapBytes);
  assign snap_flush   = draining && snap_half_q && !buf_full[SrcSnap];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      snap_half_q <= 1'b0;
      snap_low_q  <= '0;
    end else if (start) begin
      snap_half_q <= 1'b0;
    end else if (snap_keep) begin
      snap_half_q <= !snap_half_q;
      snap_low_q  <= snap_data_i;
    end else if (snap_flush) begin
      snap_half_q <= 1'b0;
    end
  end

  assign buf_push[SrcSnap] = (snap_keep && snap_half_q) || snap_flush;
  assign buf_data[SrcSnap] = snap_flush ? {64'd0, snap_low_q} : {snap_data_i, snap_low_q};
  assign buf_strb[SrcSnap] = snap_flush ? strb_t'(16'h00ff) : '1;

  // SIZES, ROOM AND FLAGS
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      llr_size_q       <= '0;
      cir_size_q       <= '0;
      cir_room_q       <= '0;
      stats_size_q     <= '0;
      stats_room_q     <= '0;
      snap_size_q      <= '0;
      snap_room_q      <= '0;
      cir_overflow_q   <= 1'b0;
      stats_overflow_q <= 1'b0;
      snap_overflow_q  <= 1'b0;
    end else if (start) begin
      llr_size_q       <= desc_o.llr_size;
      cir_size_q       <= desc_o.cir_size;
      cir_room_q       <= desc_o.cir_size;
      stats_size_q     <= desc_o.stats_size;
      stats_room_q     <= desc_o.stats_size;
      snap_size_q      <= desc_o.snap_size;
      snap_room_q      <= desc_o.snap_size;
      cir_overflow_q   <= 1'b0;
      stats_overflow_q <= 1'b0;
      snap_overflow_q  <= 1'b0;
    end else begin
      if (cir_accept && cir_en_q) begin
        if (cir_fits) cir_room_q <= cir_room_q - CirBytes;
        else cir_overflow_q <= 1'b1;
      end
      if (stats_accept && stats_en_q) begin
        if (stats_room_q >= StatsBytes) stats_room_q <= stats_room_q - StatsBytes;
        else stats_overflow_q <= 1'b1;
      end
      if (snap_accept && snap_en_q) begin
        if (snap_room_q >= SnapBytes) snap_room_q <= snap_room_q - SnapBytes;
        else snap_overflow_q <= 1'b1;
      end
    end
  end

  // WRITE ENGINE
  logic                   b_valid;
  logic [            2:0] b_source;
  logic                   b_error;
  logic [FlightWidth-1:0] in_flight;

  eu_dma_wr #(
      .mem_req_t (mem_req_t),
      .mem_rsp_t (mem_rsp_t),
      .NumSources(NumSources),
      .RespDepth (RespDepth)
  ) u_wr (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .src_valid_i(src_valid),
      .src_addr_i (src_addr),
      .src_len_i  (src_len),
      .src_take_o (src_take),
      .src_pop_o  (src_pop),
      .src_data_i (src_data),
      .src_strb_i (src_strb),
      .b_valid_o  (b_valid),
      .b_source_o (b_source),
      .b_error_o  (b_error),
      .in_flight_o(in_flight),
      .wr_req_o   (wr_req_o),
      .wr_rsp_i   (wr_rsp_i)
  );

  // LLR BYTES IN MEMORY
  // LLR bursts are answered in the order they were taken, so a queue of their lengths names the
  // burst of each B response. The count stops at the first refused LLR burst, and every byte
  // below it is then known to be in memory.
  logic [            3:0] llr_b_len;
  logic                   llr_b;
  logic                   llr_len_full;
  logic                   llr_len_empty;
  logic [FlightWidth-1:0] llr_len_count;
  logic [           31:0] llr_acked_q;  // buffer offset past the last LLR burst answered OKAY
  logic                   llr_refused_q;
  logic [           31:0] llr_in_memory;

  assign llr_b = b_valid && (b_source == 3'(SrcLlr));

  eu_fifo #(
      .Width(4),
      .Depth(RespDepth)
  ) u_llr_len (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .flush_i(1'b0),
      .push_i (src_take[SrcLlr]),
      .data_i (src_len[SrcLlr]),
      .full_o (llr_len_full),
      .pop_i  (llr_b),
      .data_o (llr_b_len),
      .empty_o(llr_len_empty),
      .count_o(llr_len_count)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      llr_acked_q   <= '0;
      llr_refused_q <= 1'b0;
    end else if (start) begin
      llr_acked_q   <= '0;
      llr_refused_q <= 1'b0;
    end else if (llr_b && !llr_refused_q) begin
      if (b_error) llr_refused_q <= 1'b1;
      else llr_acked_q <= llr_acked_q + ((32'(llr_b_len) + 32'd1) << 4);
    end
  end

  // Only the last LLR burst can end in a partial word.
  assign llr_in_memory = (llr_acked_q < llr_kept) ? llr_acked_q : llr_kept;

  // COMPLETION
  eu_cpl_t       cpl_q;
  data_t   [3:0] cpl_words_q;
  data_t   [3:0] cpl_words;
  logic    [1:0] cpl_beat_q;
  logic          streams_idle;
  logic          outputs_idle;
  logic          cpl_b;
  status_e       final_status;

  assign streams_idle = llr_idle && !stats_busy_q && !snap_half_q && (buf_idle == '1);
  assign outputs_idle = streams_idle && (in_flight == '0);
  assign cpl_ready_o  = loaded_q && (cpl_state_q == CplIdle);
  assign cpl_b        = b_valid && (b_source == 3'(SrcCpl));
  assign final_status = (cpl_q.status == StatusOk && out_error_q) ? StatusAxiError : cpl_q.status;

  always_comb begin
    cpl_words = '0;
    cpl_words[0][3:0] = final_status;
    cpl_words[0][4] = llr_overflow;
    cpl_words[0][5] = cir_overflow_q;
    cpl_words[0][6] = stats_overflow_q;
    cpl_words[0][7] = snap_overflow_q;
    cpl_words[0][15:8] = cpl_q.chan_mask;
    cpl_words[0][31:16] = cpl_q.blocks;
    cpl_words[0][63:32] = snap_size_q - snap_room_q;
    cpl_words[0][127:64] = 64'(cpl_q.ratio);
    cpl_words[1] = {64'(cpl_q.t_post), 64'(cpl_q.t_pre)};
    cpl_words[2] = {
      stats_size_q - stats_room_q, cir_size_q - cir_room_q, llr_in_memory, llr_offered
    };
    cpl_words[3] = {cycle_i, cpl_q.post_cycle};
  end

  // A failed write-back stops the fetch until the host clears the ring.
  assign wb_failed = (cpl_state_q == CplWait) && cpl_b && b_error;

  always_comb begin
    wb_error_d = wb_error_q;
    if (desc_clear_i) wb_error_d = 1'b0;
    if (wb_failed) wb_error_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cpl_state_q <= CplIdle;
      loaded_q    <= 1'b0;
      head_q      <= '0;
      cpl_q       <= '0;
      cpl_words_q <= '0;
      cpl_done_o  <= 1'b0;
      out_error_q <= 1'b0;
      wb_error_q  <= 1'b0;
    end else begin
      cpl_done_o <= 1'b0;
      wb_error_q <= wb_error_d;
      if (start) begin
        loaded_q    <= 1'b1;
        out_error_q <= 1'b0;
      end else if (b_valid && b_error && b_source != 3'(SrcCpl)) begin
        out_error_q <= 1'b1;
      end

      unique case (cpl_state_q)
        CplIdle: begin
          if (cpl_valid_i && cpl_ready_o) begin
            cpl_q       <= cpl_i;
            cpl_state_q <= CplDrain;
          end
        end

        CplDrain: begin
          if (outputs_idle) begin
            cpl_words_q <= cpl_words;
            cpl_state_q <= CplIssue;
          end
        end

        CplIssue: begin
          if (src_take[SrcCpl]) cpl_state_q <= CplWait;
        end

        CplWait: begin
          if (cpl_b) begin
            cpl_done_o  <= 1'b1;
            head_q      <= (head_q + 16'd1) & index_mask;
            loaded_q    <= 1'b0;
            cpl_state_q <= CplIdle;
          end
        end

        default: cpl_state_q <= CplIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cpl_beat_q <= '0;
    end else if (src_take[SrcCpl]) begin
      cpl_beat_q <= '0;
    end else if (src_pop[SrcCpl]) begin
      cpl_beat_q <= cpl_beat_q + 2'd1;
    end
  end

  assign src_valid[SrcCpl] = (cpl_state_q == CplIssue);
  assign src_addr[SrcCpl]  = desc_base_i + (addr_t'(head_q) << 7) + addr_t'(64);
  assign src_len[SrcCpl]   = 4'd3;

  // BEAT READS
  // The write engine reads a beat one cycle ahead of its use, from the stream RAM or from the
  // completion words, so the completion beat is registered like the RAM's read data.
  logic  cpl_read_q;
  data_t cpl_rdata_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cpl_read_q <= 1'b0;
    end else begin
      cpl_read_q <= src_pop[SrcCpl];
    end
  end

  always_ff @(posedge clk_i) begin
    if (src_pop[SrcCpl]) cpl_rdata_q <= cpl_words_q[cpl_beat_q];
  end

  assign src_data = cpl_read_q ? cpl_rdata_q : buf_rdata;
  assign src_strb = cpl_read_q ? '1 : buf_rstrb;

  // ASSERTIONS
  desc_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_n) !desc_take_i || !loaded_q)
  else $error("eu_dma descriptor taken before the previous job completed");
  cpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$past(
      cpl_valid_i && !cpl_ready_o
  ) || (cpl_valid_i && cpl_i == $past(
      cpl_i
  )))
  else $error("eu_dma completion withdrawn before it was taken");
  // The combiner and eu_omp_cir drop an item not yet taken when their job is aborted, so a valid
  // may fall without a handshake and only a change under a held valid is flagged.
  cir_held :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$past(
      cir_i.valid && !cir_ready_o
  ) || !cir_i.valid || cir_i == $past(
      cir_i
  ))
  else $error("eu_dma CIR entry changed while stalled");
  stats_held :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$past(
      stats_valid_i && !stats_ready_o
  ) || !stats_valid_i || stats_i == $past(
      stats_i
  ))
  else $error("eu_dma statistics changed while stalled");
  snap_held :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$past(
      snap_valid_i && !snap_ready_o
  ) || !snap_valid_i || snap_data_i == $past(
      snap_data_i
  ))
  else $error("eu_dma snapshot word changed while stalled");
  writeback_after_outputs :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !src_take[SrcCpl] || (in_flight == '0 && outputs_idle))
  else $error("eu_dma write-back issued with output writes outstanding");
  done_after_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !cpl_b || (cpl_state_q == CplWait && in_flight == FlightWidth'(1) && streams_idle))
  else $error("eu_dma write-back response out of order");
  done_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !cpl_done_o || (in_flight == '0 && buf_idle == '1))
  else $error("eu_dma cpl_done_o with output writes outstanding");
  llr_len_room :
  assert property (@(posedge clk_i) disable iff (!rst_n) !src_take[SrcLlr] || !llr_len_full)
  else $error("eu_dma LLR burst queue overflow");
  llr_b_owed :
  assert property (@(posedge clk_i) disable iff (!rst_n) !llr_b || !llr_len_empty)
  else $error("eu_dma LLR response with no LLR burst outstanding");
  llr_len_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_n) llr_len_count <= in_flight)
  else $error("eu_dma more LLR bursts owed than bursts in flight");
  llr_len_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n) !start || llr_len_empty)
  else $error("eu_dma job started with LLR bursts outstanding");
  error_matches_flags :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_error_q == (fetch_error || wb_error_q))
  else $error("eu_dma descriptor error disagrees with the fetch and write-back flags");
  failed_with_flag :
  assert property (@(posedge clk_i) disable iff (!rst_n) !desc_failed_q || desc_error_q)
  else $error("eu_dma failure pulse without the held descriptor error");
  ring_size :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !rd_req_o.ar_valid || ((desc_count_i & index_mask) == '0 && desc_count_i != 16'd1))
  else $error("eu_dma descriptor count is not a power of two from 2 to 65,536");
  base_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !rd_req_o.ar_valid || (desc_base_i[6:0] == '0))
  else $error("eu_dma descriptor ring base not aligned to 128 bytes");

endmodule
