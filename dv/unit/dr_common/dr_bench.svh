// Bench of the dr_* tests: eu_dop_refine with a resampler, scratch and reference port models.
module tb;
  import eu_pkg::*;

  localparam int unsigned CorePeriod = 3000;
  localparam int unsigned MaxSpan = 4096 + 2 * 1024;
  localparam int unsigned RefDepth = 4096;
  localparam int unsigned RefLatency = 2;
  localparam int unsigned AbortLimit = 200;  // cycles from the end of the drain to the response

  // CASE SETTINGS
  int unsigned len_pre;
  int unsigned len_post;
  int unsigned win;
  int unsigned chan_mask;
  int unsigned pre_bank;
  int unsigned post_bank;
  logic [55:0] t_pre;
  logic [55:0] t_post;
  logic [35:0] ratio;
  logic [31:0] cd_step;
  int unsigned ready_pct;
  int unsigned gap_pct;
  longint unsigned abort_at;
  int error_span;
  longint unsigned budget;
  int unsigned point_period;
  addr_t scratch_base;
  longint unsigned scratch_bytes;  // from the layout formula, not from the design
  longint unsigned span_stride;
  int unsigned osr_log2;
  int unsigned lg;

  logic [255:0] span_pre_data[MaxSpan];
  logic [255:0] span_post_data[MaxSpan];
  logic [15:0] ref_table[4 * RefDepth];

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  eu_job_t job;
  logic start_valid;
  logic start_ready;
  logic abort;
  logic rsp_valid;
  eu_refine_rsp_t rsp;
  logic busy;
  logic span_valid;
  logic span_ready;
  eu_rs_span_t span;
  logic point_valid;
  logic point_ready;
  eu_rs_point_t point;
  logic span_done;
  logic span_error;
  eu_ref_rd_req_t ref_req;
  eu_ref_rd_rsp_t ref_rsp;
  eu_fft_req_t fft_req;
  eu_fft_rsp_t fft_rsp;
  eu_fft_rsp_t fft_b_rsp;
  eu_mem_req_t [1:0] scratch_req;  // read, write
  eu_mem_rsp_t [1:0] scratch_rsp;

  int unsigned errors;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  eu_tb_watchdog #(.DefaultLimit(60_000_000)) u_watchdog (.clk_i(clk));

  eu_dop_refine u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .abort_i      (abort),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .busy_o       (busy),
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
      .rd_req_o     (scratch_req[0]),
      .rd_rsp_i     (scratch_rsp[0]),
      .wr_req_o     (scratch_req[1]),
      .wr_rsp_i     (scratch_rsp[1])
  );

  eu_fft u_fft (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .a_req_i(fft_req),
      .a_rsp_o(fft_rsp),
      .b_req_i('0),
      .b_rsp_o(fft_b_rsp)
  );

  eu_tb_mem_port #(
      .NumPorts(2),
      .SeedSalt(7)
  ) u_scratch (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(scratch_req),
      .mem_rsp_o(scratch_rsp)
  );

  // CASE FILES
  task automatic read_case();
    int fd;
    int count;
    fd = $fopen("cfg.txt", "r");
    if (fd == 0) $fatal(1, "cfg.txt missing");
    count =
        $fscanf(fd, "%d %d %d %h %d %d", len_pre, len_post, win, chan_mask, pre_bank, post_bank);
    count += $fscanf(fd, "%h %h %h %h", t_pre, t_post, ratio, cd_step);
    count += $fscanf(
        fd, "%d %d %d %d %d %d", ready_pct, gap_pct, abort_at, error_span, budget, point_period
    );
    count += $fscanf(fd, "%h %d %d", scratch_base, scratch_bytes, span_stride);
    count += $fscanf(fd, "%d %d", osr_log2, lg);
    if (count != 21) $fatal(1, "cfg.txt has %0d of 21 fields", count);
    $fclose(fd);
    $readmemh("span_pre.hex", span_pre_data, 0, len_pre + 2 * win - 1);
    $readmemh("span_post.hex", span_post_data, 0, len_post + 2 * win - 1);
    $readmemh("ref.hex", ref_table);
  endtask

  // REFERENCE PORT
  // Ready at random, as when the streaming correlator holds the bank, and data two
  // cycles after the request.
  logic            [15:0] ref_pipe_data  [RefLatency];
  logic                   ref_pipe_valid [RefLatency];
  logic                   ref_ready_roll;
  longint unsigned        ref_reads;

  always @(posedge clk) begin
    ref_ready_roll <= ($urandom % 100) < ready_pct;
  end

  always_comb begin
    ref_rsp       = '0;
    ref_rsp.ready = ref_req.valid && ref_ready_roll;
    ref_rsp.valid = ref_pipe_valid[RefLatency-1];
    ref_rsp.re    = ref_pipe_data[RefLatency-1][7:0];
    ref_rsp.im    = ref_pipe_data[RefLatency-1][15:8];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < RefLatency; i++) ref_pipe_valid[i] <= 1'b0;
    end else begin
      ref_pipe_valid[0] <= ref_rsp.ready;
      ref_pipe_data[0]  <= ref_table[{ref_req.post, ref_req.bank, ref_req.addr}];
      for (int i = 1; i < RefLatency; i++) begin
        ref_pipe_valid[i] <= ref_pipe_valid[i-1];
        ref_pipe_data[i]  <= ref_pipe_data[i-1];
      end
      if (ref_rsp.ready) begin
        ref_reads++;
        if (ref_req.bank != (ref_req.post ? 1'(post_bank) : 1'(pre_bank))) begin
          $display("ERROR: reference read from bank %0d of the %s table", ref_req.bank,
                   ref_req.post ? "postamble" : "preamble");
          errors++;
        end
      end
    end
  end

  // SCRATCH BOUNDS
  // Every access of the pass must stay inside the area that the layout gives the mode.
  longint unsigned scratch_reads;
  longint unsigned scratch_writes;

  function automatic void check_scratch(input addr_t addr, input longint unsigned bytes,
                                        input string what);
    if (addr < scratch_base || 64'(addr) + bytes > 64'(scratch_base) + scratch_bytes) begin
      $display("ERROR: %s of %0d bytes at %h outside scratch %h + %0d", what, bytes, addr,
               scratch_base, scratch_bytes);
      errors++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && scratch_req[0].ar_valid && scratch_rsp[0].ar_ready) begin
      check_scratch(scratch_req[0].ar_addr, 16 * (longint'(scratch_req[0].ar_len) + 1), "read");
      scratch_reads++;
    end
    if (rst_n && scratch_req[1].aw_valid && scratch_rsp[1].aw_ready) begin
      check_scratch(scratch_req[1].aw_addr, 16 * (longint'(scratch_req[1].aw_len) + 1), "write");
      scratch_writes++;
    end
    if (rst_n && (scratch_req[0].aw_valid || scratch_req[1].ar_valid)) begin
      $display("ERROR: write on the read port or read on the write port");
      errors++;
    end
    if (rst_n && error_span < 100 && (scratch_rsp[0].r_valid && scratch_rsp[0].r_resp != 0
                                      || scratch_rsp[1].b_valid && scratch_rsp[1].b_resp != 0)) begin
      $display("ERROR: scratch model answered with an error");
      errors++;
    end
  end

  // RESAMPLER MODEL
  // Each request must name a whole number of steps into one of the two spans and stay
  // inside it; the points then stream out with random gaps. A request for scratch must cover
  // its whole span, whose samples then go to the scratch model one position at a time.
  logic            [79:0] span_start           [2];
  int unsigned            spans_taken;
  longint unsigned        points_sent;
  bit                     stream_on;
  int unsigned            stream_span;
  int unsigned            stream_index;
  int unsigned            stream_left;
  int unsigned            done_delay;
  bit                     done_pending;
  bit                     done_with_error;
  bit                     aborted;
  bit                     abort_hold;
  int unsigned            pace;
  bit                     scratch_on;
  addr_t                  scratch_addr;
  longint unsigned        scratch_model_writes;

  // Scratch sample format: I in bits 15:0, Q in bits 31:16. A span word holds re above im.
  task automatic write_sample(input addr_t addr, input logic [31:0] value);
    logic [127:0] data;
    logic [ 15:0] strb;
    check_scratch(addr, 4, "model write");
    data = 128'({value[15:0], value[31:16]}) << (32 * addr[3:2]);
    strb = 16'hF << (4 * addr[3:2]);
    u_scratch.write_word(addr, data, strb);
    scratch_model_writes++;
  endtask

  function automatic int span_of(input eu_rs_span_t request);
    for (int which = 0; which < 2; which++) begin
      if (request.rot_origin == span_start[which][79:32]) return which;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      span_ready   <= 1'b0;
      point_valid  <= 1'b0;
      span_done    <= 1'b0;
      span_error   <= 1'b0;
      stream_on    <= 1'b0;
      scratch_on   <= 1'b0;
      done_pending <= 1'b0;
      pace         <= 0;
    end else begin
      span_done  <= 1'b0;
      span_error <= 1'b0;
      span_ready <= !stream_on && !scratch_on && !done_pending && !abort && ($urandom % 4 == 0);

      if (span_valid && span_ready) begin
        automatic int which = span_of(span);
        automatic logic [79:0] offset;
        automatic longint unsigned steps;
        automatic int unsigned length;
        if (which < 0) begin
          $display("ERROR: span request with carrier origin %0d names neither span",
                   span.rot_origin);
          errors++;
          which = 0;
        end
        length = (which == 0 ? len_pre : len_post) + 2 * win;
        offset = span.start - span_start[which];
        steps  = offset / 80'(ratio);
        if (span.start < span_start[which] || 80'(steps) * 80'(ratio) != offset) begin
          $display("ERROR: span start %h is not a whole number of steps from %h", span.start,
                   span_start[which]);
          errors++;
        end
        if (span.step != ratio || span.cd_step_in != cd_step || span.chan_mask != 8'(chan_mask))
        begin
          $display("ERROR: span request carries step %h, carrier step %h, mask %h", span.step,
                   span.cd_step_in, span.chan_mask);
          errors++;
        end
        if (steps + longint'(span.count) > longint'(length) || span.count == 0) begin
          $display("ERROR: span of %0d points from %0d runs past %0d", span.count, steps, length);
          errors++;
        end
        if (span.to_scratch) begin
          if (steps != 0 || span.count != 16'(length) || span.base != scratch_base + 40'd512
              || 64'(span.stride) != span_stride) begin
            $display("ERROR: scratch span from step %0d of %0d points to %h, stride %0d", steps,
                     span.count, span.base, span.stride);
            errors++;
          end
          scratch_addr <= span.base;
        end
        spans_taken++;
        scratch_on      <= span.to_scratch;
        stream_on       <= !span.to_scratch;
        stream_span     <= which;
        stream_index    <= int'(steps);
        stream_left     <= span.count;
        done_with_error <= int'(spans_taken) == error_span + 1;
        point_valid     <= 1'b0;
      end else if (scratch_on) begin
        if (abort || aborted) begin
          scratch_on   <= 1'b0;
          done_pending <= 1'b1;
          done_delay   <= 30;
        end else if (pace != 0) begin
          pace <= pace - 1;
        end else if (($urandom % 100) >= gap_pct) begin
          for (int ch = 0; ch < 8; ch++) begin
            if (chan_mask[ch]) begin
              write_sample(
                  scratch_addr + addr_t'(span_stride) * addr_t'(ch) + addr_t'(4 * stream_index),
                  stream_span == 0 ? span_pre_data[stream_index][32*ch+:32]
                                            : span_post_data[stream_index][32*ch+:32]);
            end
          end
          pace         <= point_period;
          stream_index <= stream_index + 1;
          stream_left  <= stream_left - 1;
          if (stream_left == 1) begin
            scratch_on   <= 1'b0;
            done_pending <= 1'b1;
            done_delay   <= $urandom % 12;
          end
        end
      end else if (stream_on) begin
        if (abort || aborted) begin
          stream_on    <= 1'b0;
          point_valid  <= 1'b0;
          done_pending <= 1'b1;
          done_delay   <= 30;
        end else if (pace != 0 && !point_valid) begin
          pace <= pace - 1;
        end else if (!point_valid || point_ready) begin
          if (point_valid) begin
            pace <= point_period > 1 ? point_period - 1 : 0;
            points_sent++;
            stream_index <= stream_index + 1;
            stream_left  <= stream_left - 1;
          end
          if (point_valid && stream_left == 1) begin
            point_valid  <= 1'b0;
            stream_on    <= 1'b0;
            done_pending <= 1'b1;
            done_delay   <= $urandom % 12;
          end else begin
            automatic int unsigned next = point_valid ? stream_index + 1 : stream_index;
            automatic int unsigned left = point_valid ? stream_left - 1 : stream_left;
            point_valid  <= ($urandom % 100) >= gap_pct && !(point_valid && point_period > 1);
            point.sample <= stream_span == 0 ? span_pre_data[next] : span_post_data[next];
            point.last   <= left == 1;
          end
        end
      end else if (done_pending) begin
        if (done_delay == 0) begin
          done_pending <= 1'b0;
          span_done    <= 1'b1;
          span_error   <= done_with_error;
        end else begin
          done_delay <= done_delay - 1;
        end
      end
    end
  end

  // DEBUG TAPS
  int profile_fd;
  int grid_fd;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_profile.u_sum.word_valid_q) begin
      $fdisplay(profile_fd, "%0d %0d %0d %0d", u_dut.u_profile.u_sum.word_post_q,
                u_dut.u_profile.u_sum.word_index_q, u_dut.u_profile.u_sum.word_q[30:24],
                u_dut.u_profile.u_sum.word_q[23:0]);
    end
    if (rst_n && u_dut.u_fine.grid_valid_o) begin
      $fdisplay(grid_fd, "%0d %0d", u_dut.u_seq.post_q, u_dut.u_fine.grid_power_o);
    end
  end

  // SEQUENCE
  longint unsigned start_cycle;
  longint unsigned rsp_cycle;
  longint unsigned last_done_cycle;
  longint unsigned xcorr_done_cycle;
  longint unsigned drained_cycle;
  longint unsigned abort_cycle;
  int unsigned     first_status;

  // Cycles of each snapshot chunk on the lanes, from its span request to the lanes' idle
  longint unsigned snap_start_cycle;
  longint unsigned snap_cycles      [2];

  always @(posedge clk) begin
    if (span_done) last_done_cycle <= cycle;
    if (u_dut.xcorr_done) xcorr_done_cycle <= cycle;
    if (u_dut.mac_start) snap_start_cycle <= cycle;
    if (rst_n && $fell(u_dut.mac_busy)) snap_cycles[u_dut.post] <= cycle - snap_start_cycle;
    // span_valid is registered, so it may still show in the abort's own cycle, when the
    // resampler refuses it. The check starts in the next cycle and reads abort, which is
    // driven with nonblocking writes, to stay clear of the race with aborted.
    abort_hold <= aborted && (abort_hold || abort);
    if (rst_n && abort_hold && span_valid) begin
      $display("ERROR: span requested after the abort");
      errors++;
    end
  end

  task automatic run_pass(input bit stop_early);
    start_cycle = 0;
    rsp_cycle = 0;
    abort_cycle = 0;
    xcorr_done_cycle = 0;
    snap_cycles[0] = 0;
    snap_cycles[1] = 0;
    spans_taken = 0;
    points_sent = 0;
    ref_reads = 0;
    scratch_reads = 0;
    scratch_writes = 0;
    scratch_model_writes = 0;
    if (profile_fd != 0) $fclose(profile_fd);
    if (grid_fd != 0) $fclose(grid_fd);
    profile_fd = $fopen("profile.txt", "w");
    grid_fd = $fopen("grid.txt", "w");

    start_valid <= 1'b1;
    @(posedge clk iff start_ready);
    start_valid <= 1'b0;
    start_cycle = cycle;

    fork
      begin
        if (stop_early && abort_at != 0) begin
          repeat (abort_at) @(posedge clk);
          if (!rsp_valid) begin
            $display("abort in state %s, %s span", u_dut.u_seq.state_q.name(),
                     u_dut.u_seq.post_q ? "postamble" : "preamble");
            abort <= 1'b1;
            aborted = 1;
            abort_cycle = cycle;
            @(posedge clk);
            abort <= 1'b0;
          end
        end
      end
      begin
        @(posedge clk iff rsp_valid);
        rsp_cycle = cycle;
      end
    join_any
    wait (rsp_cycle != 0);
    disable fork;

    if (aborted && (done_pending || stream_on || scratch_on)) begin
      $display("ERROR: response while the resampler still drains");
      errors++;
    end
    // The response follows the abort or the failed span once the resampler and the correlation
    // are drained.
    drained_cycle = abort_cycle > last_done_cycle ? abort_cycle : last_done_cycle;
    if (xcorr_done_cycle > drained_cycle) drained_cycle = xcorr_done_cycle;
    if (stop_early && (aborted || error_span >= 0) && rsp_cycle > drained_cycle + AbortLimit) begin
      $display("ERROR: response %0d cycles after the abort, %0d after the last span, %0d after %s",
               rsp_cycle - abort_cycle, rsp_cycle - last_done_cycle, rsp_cycle - xcorr_done_cycle,
               "the correlation's done");
      errors++;
    end
    if (budget != 0 && rsp_cycle - start_cycle > budget) begin
      $display("ERROR: pass took %0d cycles, limit %0d", rsp_cycle - start_cycle, budget);
      errors++;
    end
    repeat (10) @(posedge clk);
    if (busy) begin
      $display("ERROR: still busy after the response");
      errors++;
    end
    if (aborted && (scratch_on || u_scratch.total_outstanding() != 0)) begin
      $display("ERROR: response while scratch traffic is still open");
      errors++;
    end
    $display("pass: status %0d, %0d cycles, %0d span requests, %0d points, %0d reference reads",
             rsp.status, rsp_cycle - start_cycle, spans_taken, points_sent, ref_reads);
    $display("scratch: %0d sample writes by the resampler model, %0d read and %0d write bursts",
             scratch_model_writes, scratch_reads, scratch_writes);
  endtask

  initial begin
    int fd;
    errors = 0;
    aborted = 0;
    profile_fd = 0;
    grid_fd = 0;
    read_case();

    job = '0;
    job.t_pre = t_pre;
    job.t_post = t_post;
    job.ratio = ratio;
    job.cd_step_in = cd_step;
    job.chan_mask = 8'(chan_mask);
    job.mode.pre_len = 13'(len_pre);
    job.mode.post_len = 13'(len_post);
    job.mode.pre_bank = 1'(pre_bank);
    job.mode.post_bank = 1'(post_bank);
    job.mode.refine_enable = 1'b1;
    job.mode.refine_win = 12'(win);
    job.mode.osr_log2 = 2'(osr_log2);
    job.mode.lg = 13'(lg);
    job.scratch_base = scratch_base;
    span_start[0] = {t_pre, 24'd0} - 80'(win) * 80'(ratio);
    span_start[1] = {t_post, 24'd0} - 80'(win) * 80'(ratio);

    rst_n = 1'b0;
    start_valid = 1'b0;
    abort = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // A pass that stops early is followed by a clean one, which must match the model.
    // Cases 100 and 101 of error_span answer the writes of the reference spectrum or the reads
    // of channel 0's span with SLVERR in the first pass.
    first_status = 0;
    if (error_span == 100) begin
      u_scratch.add_error_range(scratch_base + addr_t'(512 + 8 * span_stride),
                                scratch_base + addr_t'(scratch_bytes) - 1, 2'b10);
    end else if (error_span == 101) begin
      u_scratch.add_error_range(scratch_base + 40'd512, scratch_base + addr_t'(511 + span_stride),
                                2'b10);
    end
    run_pass(1'b1);
    u_scratch.clear_error_ranges();
    if (abort_at != 0 || error_span >= 0) begin
      first_status = rsp.status;
      aborted = 0;
      error_span = -1;
      repeat (20) @(posedge clk);
      run_pass(1'b0);
    end

    fd = $fopen("result.txt", "w");
    $fdisplay(fd, "first_status %0d", first_status);
    $fdisplay(fd, "status %0d", rsp.status);
    $fdisplay(fd, "t_pre %0d", rsp.t_pre);
    $fdisplay(fd, "t_post %0d", rsp.t_post);
    $fdisplay(fd, "align %0d", $signed(u_dut.align));
    $fdisplay(fd, "peak_pre %0d", u_dut.u_seq.peak_q[0]);
    $fdisplay(fd, "peak_post %0d", u_dut.u_seq.peak_q[1]);
    $fdisplay(fd, "fine_pre %0d", $signed(u_dut.u_seq.fine_q[0]));
    $fdisplay(fd, "fine_post %0d", $signed(u_dut.u_seq.fine_q[1]));
    $fdisplay(fd, "cycles %0d", rsp_cycle - start_cycle);
    $fdisplay(fd, "snap_cycles_pre %0d", snap_cycles[0]);
    $fdisplay(fd, "snap_cycles_post %0d", snap_cycles[1]);
    $fdisplay(fd, "spans %0d", spans_taken);
    $fdisplay(fd, "points %0d", points_sent);
    $fdisplay(fd, "ref_reads %0d", ref_reads);
    $fdisplay(fd, "scratch_reads %0d", scratch_reads);
    $fdisplay(fd, "scratch_writes %0d", scratch_writes);
    $fdisplay(fd, "scratch_model_writes %0d", scratch_model_writes);
    $fclose(fd);
    $fclose(profile_fd);
    $fclose(grid_fd);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
