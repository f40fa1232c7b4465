// Scratch reads of the correlation by transforms, delivered as one sample stream in load order.
module eu_dr_xrd
  import eu_pkg::*;
#(
    parameter  eu_cfg_t     Cfg           = EuCfgDefault,
    parameter  type         mem_req_t     = eu_mem_req_t,
    parameter  type         mem_rsp_t     = eu_mem_rsp_t,
    parameter  int unsigned MaxJobs       = 2 * NumCh,
    localparam int unsigned JobWidth      = $clog2(MaxJobs + 1),
    localparam int unsigned JobIndexWidth = $clog2(MaxJobs)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic                         stop_i,
    // jobs of the command, stable from start_i on
    input  logic     [JobWidth-1:0]      jobs_i,
    input  logic     [ MaxJobs-1:0]      job_spec_i,      // 1 for the reference spectrum
    input  logic     [ MaxJobs-1:0][2:0] job_chan_i,
    input  addr_t                        span_base_i,
    input  logic     [        31:0]      span_stride_i,
    input  logic     [        13:0]      span_words_i,
    input  addr_t                        spec_base_i,
    input  logic     [        13:0]      spec_words_i,
    input  logic                         span_ready_i,
    input  logic                         spec_ready_i,
    // samples
    output logic                         sample_valid_o,
    input  logic                         sample_ready_i,
    output logic     [        31:0]      sample_o,
    output logic                         sample_spec_o,   // the head belongs to a spectrum job
    // memory
    output mem_req_t                     rd_req_o,
    // Only the read channel of the port is used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rsp_t                     rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         idle_o,
    output logic                         error_o
);

  localparam int unsigned Depth = 64;  // beats, four bursts
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned BeatWidth = 12;
  localparam int unsigned BurstWidth = $clog2(Cfg.MemOutstanding + 1);

  typedef logic [JobWidth-1:0] job_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [CountWidth-1:0] count_t;

  // JOB BASE
  // The channel offset and the base take one register stage each before the first burst.
  job_t         job_q;
  beat_t        issued_q;
  logic  [ 1:0] setup_q;
  logic  [34:0] offset_q;
  addr_t        base_q;
  logic         job_spec;
  logic  [13:0] job_words;
  beat_t        job_beats;

  assign job_spec  = job_spec_i[JobIndexWidth'(job_q)];
  assign job_words = job_spec ? spec_words_i : span_words_i;
  assign job_beats = beat_t'((job_words + 14'd3) >> 2);

  // ISSUE
  logic                    ar_valid_q;
  addr_t                   ar_addr_q;
  logic   [           3:0] ar_len_q;
  logic                    ar_take;
  count_t                  owed_q;  // beats requested and not yet arrived
  logic   [BurstWidth-1:0] bursts_q;
  count_t                  fifo_count;
  beat_t                   remaining;
  logic   [           4:0] next_beats;
  logic                    job_allowed;
  logic                    may_issue;

  assign ar_take = ar_valid_q && rd_rsp_i.ar_ready;
  assign remaining = job_beats - issued_q;
  assign next_beats = (remaining > beat_t'(MaxBurst)) ? 5'(MaxBurst) : 5'(remaining);
  assign job_allowed = job_spec ? spec_ready_i : span_ready_i;
  assign may_issue = !stop_i && (job_q != jobs_i) && (setup_q == 2'd0) && job_allowed
                     && (32'(fifo_count) + 32'(owed_q) + 32'(next_beats) <= Depth)
                     && (32'(bursts_q) < Cfg.MemOutstanding);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q      <= '0;
      issued_q   <= '0;
      setup_q    <= '0;
      offset_q   <= '0;
      base_q     <= '0;
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
    end else if (start_i) begin
      job_q    <= '0;
      issued_q <= '0;
      setup_q  <= 2'd2;
    end else begin
      if (setup_q == 2'd2) begin
        offset_q <= 35'(job_chan_i[JobIndexWidth'(job_q)]) * 35'(span_stride_i);
        setup_q  <= 2'd1;
      end else if (setup_q == 2'd1) begin
        base_q  <= job_spec ? spec_base_i : span_base_i + addr_t'(offset_q);
        setup_q <= 2'd0;
      end

      if (ar_take) begin
        ar_valid_q <= 1'b0;
      end else if (!ar_valid_q && may_issue) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= base_q + (addr_t'(issued_q) << 4);
        ar_len_q   <= 4'(next_beats - 5'd1);
        if (issued_q + beat_t'(next_beats) == job_beats) begin
          job_q    <= job_q + 1'b1;
          issued_q <= '0;
          setup_q  <= 2'd2;
        end else begin
          issued_q <= issued_q + beat_t'(next_beats);
        end
      end
    end
  end

  // RESPONSES
  logic r_take;
  logic r_push;

  assign r_take = rd_rsp_i.r_valid;
  assign r_push = r_take && !stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      bursts_q <= '0;
      error_o  <= 1'b0;
    end else begin
      owed_q   <= owed_q + (ar_take ? count_t'(ar_len_q) + 1'b1 : '0) - count_t'(r_take);
      bursts_q <= bursts_q + BurstWidth'(ar_take) - BurstWidth'(r_take && rd_rsp_i.r_last);
      if (start_i) begin
        error_o <= 1'b0;
      end else if (r_take && rd_rsp_i.r_resp[1]) begin
        error_o <= 1'b1;
      end
    end
  end

  always_comb begin
    rd_req_o          = '0;
    rd_req_o.ar_valid = ar_valid_q;
    rd_req_o.ar_addr  = ar_addr_q;
    rd_req_o.ar_len   = ar_len_q;
    rd_req_o.r_ready  = 1'b1;
  end

  assign idle_o = !ar_valid_q && (bursts_q == '0);

  // BEAT QUEUE
  logic         fifo_full;
  logic         fifo_empty;
  logic         fifo_pop;
  data_t        fifo_head;
  job_t         out_job_q;
  logic  [13:0] out_word_q;
  logic  [13:0] out_words;
  logic         out_spec;
  logic         sample_take;
  logic         word_last;

  eu_fifo #(
      .Width(DataWidth),
      .Depth(Depth)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(stop_i || start_i),
      .push_i (r_push),
      .data_i (rd_rsp_i.r_data),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (fifo_head),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // UNPACK
  assign out_spec       = job_spec_i[JobIndexWidth'(out_job_q)];
  assign out_words      = out_spec ? spec_words_i : span_words_i;
  assign word_last      = (out_word_q + 14'd1 == out_words);
  assign sample_valid_o = !fifo_empty && !stop_i;
  assign sample_o       = fifo_head[32*out_word_q[1:0]+:32];
  assign sample_spec_o  = out_spec;
  assign sample_take    = sample_valid_o && sample_ready_i;
  assign fifo_pop       = sample_take && (out_word_q[1:0] == 2'd3 || word_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_job_q  <= '0;
      out_word_q <= '0;
    end else if (start_i) begin
      out_job_q  <= '0;
      out_word_q <= '0;
    end else if (sample_take) begin
      if (word_last) begin
        out_job_q  <= out_job_q + 1'b1;
        out_word_q <= '0;
      end else begin
        out_word_q <= out_word_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_q && !rd_rsp_i.ar_ready |=> ar_valid_q && $stable(
      ar_addr_q
  ) && $stable(
      ar_len_q
  ))
  else $error("eu_dr_xrd withdrew or changed a read burst");
  room_for_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_take |-> 32'(fifo_count) + 32'(owed_q) + 32'(ar_len_q) + 1 <= Depth)
  else $error("eu_dr_xrd read burst without room for its beats");
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_push && fifo_full))
  else $error("eu_dr_xrd beat queue overflow");
  no_stray_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_take && owed_q == '0))
  else $error("eu_dr_xrd beat without an outstanding burst");
  burst_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(bursts_q) <= Cfg.MemOutstanding)
  else $error("eu_dr_xrd more read bursts in flight than the port allows");
  within_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_q |-> 13'(ar_addr_q[11:0]) + ((13'(ar_len_q) + 13'd1) << 4) <= 13'h1000)
  else $error("eu_dr_xrd read burst crosses 4 KB");

endmodule
