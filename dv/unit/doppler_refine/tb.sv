// Doppler scale trials through the ring, the refinement pass and the recomputed job record.
module tb;
  import eu_pkg::*;

  `include "doppler_bench.svh"

  localparam addr_t RingBase = 40'h00_4000_0000;

  logic               span_valid;
  logic               span_ready;
  eu_rs_span_t        span;
  logic               point_valid;
  logic               point_ready;
  eu_rs_point_t       point;
  logic               span_done;
  logic               span_error;
  logic               rs_done_valid;
  eu_blk_done_t       rs_done;

  eu_mem_req_t  [4:0] mem_req;  // ring writer, resampler and pass read and write
  eu_mem_rsp_t  [4:0] mem_rsp;
  eu_fft_req_t        fft_req;
  eu_fft_rsp_t        fft_rsp;
  eu_fft_rsp_t        fft_b_rsp;

  // DEVICES UNDER TEST
  eu_ring_wr u_ring_wr (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .mode_i         (mode),
      .bb_valid_i     (bb_valid),
      .bb_frame_i     (bb_frame),
      .mem_req_o      (mem_req[0]),
      .mem_rsp_i      (mem_rsp[0]),
      .commit_ptr_o   (commit_ptr),
      .protect_valid_i(protect_valid),
      .protect_ptr_i  (protect_ptr),
      .drop_o         (ring_drop),
      .drop_index_o   (ring_drop_index),
      .error_o        (ring_error)
  );

  // The block pass of the resampler is not run, so its command port stays idle and the
  // sequencer's resampler commands go to a stub below.
  eu_resampler u_resampler (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .abort_i      (job_abort),
      .tbl_wr_i     (tbl_wr),
      .commit_ptr_i (commit_ptr),
      .cmd_valid_i  (1'b0),
      .cmd_ready_o  (),
      .cmd_i        ('0),
      .done_valid_o (rs_done_valid),
      .done_o       (rs_done),
      .span_valid_i (span_valid),
      .span_ready_o (span_ready),
      .span_i       (span),
      .point_valid_o(point_valid),
      .point_ready_i(point_ready),
      .point_o      (point),
      .span_done_o  (span_done),
      .span_error_o (span_error),
      .rd_req_o     (mem_req[1]),
      .rd_rsp_i     (mem_rsp[1]),
      .wr_req_o     (mem_req[2]),
      .wr_rsp_i     (mem_rsp[2])
  );

  eu_dop_refine u_dop_refine (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .start_valid_i(refine_req_valid),
      .start_ready_o(refine_req_ready),
      .abort_i      (job_abort),
      .rsp_valid_o  (refine_rsp_valid),
      .rsp_o        (refine_rsp),
      .busy_o       (refine_busy),
      .span_valid_o (span_valid),
      .span_ready_i (span_ready),
      .span_o       (span),
      .point_valid_i(point_valid),
      .point_ready_o(point_ready),
      .point_i      (point),
      .span_done_i  (span_done),
      .span_error_i (span_error),
      .ref_req_o    (ref_req),
      .ref_rsp_i    (ref_rsp),
      .fft_req_o    (fft_req),
      .fft_rsp_i    (fft_rsp),
      .rd_req_o     (mem_req[3]),
      .rd_rsp_i     (mem_rsp[3]),
      .wr_req_o     (mem_req[4]),
      .wr_rsp_i     (mem_rsp[4])
  );

  // Port B stands for eu_omp, which is idle while the pass runs.
  eu_fft u_fft (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .a_req_i(fft_req),
      .a_rsp_o(fft_rsp),
      .b_req_i('0),
      .b_rsp_o(fft_b_rsp)
  );

  eu_tb_mem_port #(
      .NumPorts(5)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp)
  );

  int refine_file;

  // SCRATCH BOUNDS
  // The pass's spans and spectrum must stay inside the job's area as the layout sizes it.
  int unsigned scratch_faults;

  function automatic longint unsigned refine_bytes(input eu_mode_t m);
    longint unsigned longest = (m.pre_len > m.post_len) ? m.pre_len : m.post_len;
    longint unsigned points = longest + 2 * longint'(m.refine_win);
    longint unsigned stride = (4 * points + 255) / 256 * 256;
    longint unsigned transform = 1;
    while (transform < points) transform *= 2;
    return 512 + 8 * stride + 4 * transform;
  endfunction

  function automatic void check_scratch(input addr_t addr, input logic [3:0] len);
    longint unsigned bytes = 16 * (longint'(len) + 1);
    if (addr < job.scratch_base || 64'(addr) + bytes > 64'(job.scratch_base) + refine_bytes(
            mode
        )) begin
      $display("scratch access of %0d bytes at %h outside %h + %0d", bytes, addr, job.scratch_base,
               refine_bytes(mode));
      scratch_faults++;
    end
  endfunction

  // PASS MONITOR
  // Lines of refine.txt, in the order they happen: the coarse record when the pass takes the
  // request, the answer, and the record that the first block command of the job carries.
  longint      pass_start;
  int unsigned passes;
  int unsigned answers;
  int unsigned first_blocks;
  int unsigned no_peaks;
  int unsigned span_errors;
  int unsigned ring_drops;
  int unsigned scratch_writes;
  logic        abort_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes         <= 0;
      answers        <= 0;
      first_blocks   <= 0;
      no_peaks       <= 0;
      span_errors    <= 0;
      ring_drops     <= 0;
      scratch_writes <= 0;
      abort_seen     <= 1'b0;
    end else begin
      if (refine_req_valid && refine_req_ready) begin
        $fdisplay(refine_file, "req %0d %h %h %h %0d", job.tag, job.t_pre, job.t_post, job.ratio,
                  cycle);
        pass_start <= cycle;
        passes     <= passes + 1;
      end
      if (refine_rsp_valid) begin
        $fdisplay(refine_file, "rsp %0d %h %h %0d", refine_rsp.status, refine_rsp.t_pre,
                  refine_rsp.t_post, cycle - pass_start);
        answers <= answers + 1;
      end
      if (cmd_valid[0] && cmd_ready[0] && cmd[0].first) begin
        $fdisplay(refine_file, "blk %0d %h %h %h %h %0d", job.tag, job.t_pre, job.t_post,
                  job.ratio, job.rs_start, cycle);
        first_blocks <= first_blocks + 1;
      end
      if (refine_no_peak) no_peaks <= no_peaks + 1;
      if (span_done && span_error) span_errors <= span_errors + 1;
      if (ring_drop) ring_drops <= ring_drops + 1;
      if (rs_done_valid || (mem_req[2].aw_valid && !refine_busy)) begin
        scratch_writes <= scratch_writes + 1;
      end
      for (int port = 2; port < 5; port++) begin
        if (mem_req[port].aw_valid && mem_rsp[port].aw_ready) begin
          check_scratch(mem_req[port].aw_addr, mem_req[port].aw_len);
        end
        if (port > 2 && mem_req[port].ar_valid && mem_rsp[port].ar_ready) begin
          check_scratch(mem_req[port].ar_addr, mem_req[port].ar_len);
        end
      end
      if (job_abort) abort_seen <= 1'b1;
    end
  end

  // STIMULUS
  initial begin
    int trials;
    int frames;
    int pace;
    int fd;
    int code;
    int refine_win;
    int ring_log2;
    bit no_peak_allowed;  // a pass may keep the coarse values

    start_bench();
    no_peak_allowed = $test$plusargs("no_peak_allowed");
    scratch_faults = 0;
    refine_file    = $fopen("refine.txt", "w");

    read_mode(trials, frames);
    fd = $fopen("refine_cfg.txt", "r");
    if (fd == 0) $fatal(1, "refine_cfg.txt missing");
    code = $fscanf(fd, "%d %d", refine_win, ring_log2);
    if (code != 2) $fatal(1, "refine_cfg.txt unreadable");
    $fclose(fd);
    mode.refine_enable = 1'b1;
    mode.refine_win    = 12'(refine_win);
    mode.ring_base     = RingBase;
    mode.ring_log2     = 5'(ring_log2);
    pace               = frame_pace();

    // Each trial gets 2 M cycles for its pass on top of the frames, about three times the pass.
    // Three times the frames and 200 k cycles a trial. A trial's pass and blocks take about
    // 90 k cycles after the last frame.
    max_cycles         = 3 * (longint'(frames) * pace + longint'(trials) * 200_000);

    release_reset();
    load_tables();
    play_frames(frames, pace);

    // The last postamble is closed by the tail, but its pass only starts once the
    // ring writer has committed the postamble span.
    wait_completions(trials, 4_000_000);

    // SUMMARY
    // A packet without a postamble completes without a pass, and check.py counts it.
    if (answers != passes || first_blocks != passes || completed_ok != passes) begin
      $display("%0d passes, %0d answers and %0d first blocks for %0d good completions", passes,
               answers, first_blocks, completed_ok);
      errors++;
    end
    if (abort_seen || span_errors != 0 || ring_drops != 0
        || (no_peaks != 0 && !no_peak_allowed)) begin
      $display("abort %0b, %0d no-peak answers, %0d span errors, %0d ring drops", abort_seen,
               no_peaks, span_errors, ring_drops);
      errors++;
    end
    if (scratch_writes != 0 || scratch_faults != 0) begin
      $display("%0d resampler writes outside a pass, %0d scratch accesses outside the area",
               scratch_writes, scratch_faults);
      errors++;
    end
    if (refine_busy || u_mem.rd_outstanding[1] != 0) begin
      $display("pass busy or span reads outstanding at the end");
      errors++;
    end
    $fclose(refine_file);
    finish_bench($sformatf("%0d jobs refined, %0d completed", passes, completions));
  end

  // PROTOCOL CHECKS
  // No block command may be offered while the pass runs.
  assert property (@(posedge clk) disable iff (!rst_n) refine_busy |-> !(|cmd_valid))
  else $error("block command offered during the refinement pass");

endmodule
