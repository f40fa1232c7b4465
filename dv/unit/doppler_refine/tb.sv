// Doppler scale trials through the ring, the refinement pass and the recomputed job record.
module tb;
  import eu_pkg::*;

  localparam int NumStages = 4;
  localparam int NumModeFields = 30;
  localparam addr_t RingBase = 40'h00_4000_0000;

  logic                           clk;
  logic                           rst_n;
  logic                           enable;
  longint                         cycle;
  longint                         max_cycles;
  int                             errors;

  eu_mode_t                       mode;
  eu_tbl_wr_t                     tbl_wr;
  logic                           bb_valid;
  eu_bb_frame_t                   bb_frame;
  eu_det_evt_t                    det_evt;
  logic                           boundary;

  frame_idx_t                     commit_ptr;
  logic                           protect_valid;
  frame_idx_t                     protect_ptr;
  logic                           ring_drop;
  frame_idx_t                     ring_drop_index;
  logic                           ring_error;
  logic                           claims_held;
  bank_use_t                      bank_use;
  logic                           desc_valid;
  eu_desc_t                       desc;
  logic                           desc_take;
  eu_job_t                        job;
  logic                           job_active;
  logic                           job_abort;
  logic                           cpl_valid;
  logic                           cpl_ready;
  eu_cpl_t                        cpl;
  logic                           cpl_done;
  irq_vec_t                       irq_events;

  logic                           refine_req_valid;
  logic                           refine_req_ready;
  logic                           refine_rsp_valid;
  eu_refine_rsp_t                 refine_rsp;
  logic                           refine_busy;
  logic                           refine_no_peak;
  logic                           span_valid;
  logic                           span_ready;
  eu_rs_span_t                    span;
  logic                           point_valid;
  logic                           point_ready;
  eu_rs_point_t                   point;
  logic                           span_done;
  logic                           span_error;
  eu_ref_rd_req_t                 ref_req;
  eu_ref_rd_rsp_t                 ref_rsp;
  logic                           rs_done_valid;
  eu_blk_done_t                   rs_done;

  eu_mem_req_t    [          4:0] mem_req;  // ring writer, resampler and pass read and write
  eu_mem_rsp_t    [          4:0] mem_rsp;
  eu_fft_req_t                    fft_req;
  eu_fft_rsp_t                    fft_rsp;
  eu_fft_rsp_t                    fft_b_rsp;

  logic           [NumStages-1:0] cmd_valid;
  logic           [NumStages-1:0] cmd_ready;
  eu_blk_cmd_t    [NumStages-1:0] cmd;
  logic           [NumStages-1:0] done_valid;
  eu_blk_done_t   [NumStages-1:0] done;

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

  eu_detector u_detector (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .enable_i  (enable),
      .mode_i    (mode),
      .tbl_wr_i  (tbl_wr),
      .bb_valid_i(bb_valid),
      .bb_frame_i(bb_frame),
      .evt_o     (det_evt),
      .boundary_o(boundary),
      .ref_req_i (ref_req),
      .ref_rsp_o (ref_rsp)
  );

  eu_job_seq u_job_seq (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .mode_i            (mode),
      .cycle_i           (64'(cycle)),
      .det_evt_i         (det_evt),
      .health_i          ('0),
      .ring_drop_i       (ring_drop),
      .ring_drop_index_i (ring_drop_index),
      .ring_error_i      (ring_error),
      .commit_ptr_i      (commit_ptr),
      .protect_valid_o   (protect_valid),
      .protect_ptr_o     (protect_ptr),
      .claims_held_o     (claims_held),
      .bank_use_o        (bank_use),
      .desc_valid_i      (desc_valid),
      .desc_i            (desc),
      .desc_take_o       (desc_take),
      .host_abort_i      (1'b0),
      .job_o             (job),
      .job_active_o      (job_active),
      .job_abort_o       (job_abort),
      .rs_cmd_valid_o    (cmd_valid[0]),
      .rs_cmd_ready_i    (cmd_ready[0]),
      .rs_cmd_o          (cmd[0]),
      .rs_done_valid_i   (done_valid[0]),
      .rs_done_i         (done[0]),
      .cfo_cmd_valid_o   (cmd_valid[1]),
      .cfo_cmd_ready_i   (cmd_ready[1]),
      .cfo_cmd_o         (cmd[1]),
      .cfo_done_valid_i  (done_valid[1]),
      .cfo_done_i        (done[1]),
      .omp_cmd_valid_o   (cmd_valid[2]),
      .omp_cmd_ready_i   (cmd_ready[2]),
      .omp_cmd_o         (cmd[2]),
      .omp_done_valid_i  (done_valid[2]),
      .omp_done_i        (done[2]),
      .comb_cmd_valid_o  (cmd_valid[3]),
      .comb_cmd_ready_i  (cmd_ready[3]),
      .comb_cmd_o        (cmd[3]),
      .comb_done_valid_i (done_valid[3]),
      .comb_done_i       (done[3]),
      .refine_req_valid_o(refine_req_valid),
      .refine_req_ready_i(refine_req_ready),
      .refine_rsp_valid_i(refine_rsp_valid),
      .refine_rsp_i      (refine_rsp),
      .refine_busy_i     (refine_busy),
      .refine_no_peak_o  (refine_no_peak),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready),
      .cpl_o             (cpl),
      .cpl_done_i        (cpl_done),
      .desc_error_i      (1'b0),
      .irq_events_o      (irq_events)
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

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles > 0 && cycle > max_cycles) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // STAGE RESPONDERS
  // Each stage takes one block at a time and reports it done a few cycles later.
  logic        [NumStages-1:0] busy;
  int                          busy_left[NumStages];
  eu_blk_cmd_t                 held     [NumStages];

  assign cmd_ready = ~busy & {NumStages{rst_n}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy       <= '0;
      done_valid <= '0;
      done       <= '0;
    end else begin
      for (int s = 0; s < NumStages; s++) begin
        done_valid[s] <= 1'b0;
        if (!busy[s] && cmd_valid[s]) begin
          busy[s]      <= 1'b1;
          held[s]      <= cmd[s];
          busy_left[s] <= 2 + int'($urandom_range(6));
        end else if (busy[s]) begin
          if (busy_left[s] == 0) begin
            busy[s]           <= 1'b0;
            done_valid[s]     <= 1'b1;
            done[s].tag       <= held[s].tag;
            done[s].blk       <= held[s].blk;
            done[s].slot      <= held[s].slot;
            done[s].axi_error <= 1'b0;
          end else begin
            busy_left[s] <= busy_left[s] - 1;
          end
        end
      end
    end
  end

  // DESCRIPTORS AND COMPLETIONS
  int unsigned desc_taken;
  int unsigned completions;
  int unsigned completed_ok;
  int          results_file;
  int          refine_file;
  int          done_delay;

  assign desc_valid = rst_n;
  assign cpl_ready  = rst_n;

  always_comb begin
    desc              = '0;
    desc.index        = 16'(desc_taken);
    desc.scratch_addr = 40'h10_0000_0000 + 40'(desc_taken) * 40'h10_0000;
    desc.scratch_size = 32'h0010_0000;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_taken  <= 0;
      completions <= 0;
      completed_ok <= 0;
      cpl_done    <= 1'b0;
      done_delay  <= -1;
    end else begin
      cpl_done <= 1'b0;
      if (desc_take) desc_taken <= desc_taken + 1;
      if (done_delay == 0) cpl_done <= 1'b1;
      if (done_delay >= 0) done_delay <= done_delay - 1;
      if (cpl_valid && cpl_ready) begin
        $fdisplay(results_file, "%h %h %h %h", cpl.status, cpl.ratio, cpl.t_pre, cpl.t_post);
        completions <= completions + 1;
        if (cpl.status == StatusOk) completed_ok <= completed_ok + 1;
        done_delay <= 3;
      end
    end
  end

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
    int            fd;
    int            frames_fd;
    int            code;
    int            seed;
    int            trials;
    int            frames;
    int            count;
    int            pace;
    int            table_id;
    int            bank;
    int            addr;
    int            data;
    int            refine_win;
    int            ring_log2;
    int            values     [NumModeFields];
    logic   [31:0] words      [        NumCh];
    longint        idle;

    errors         = 0;
    scratch_faults = 0;
    cycle          = 0;
    max_cycles     = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n        = 1'b0;
    enable       = 1'b0;
    mode         = '0;
    tbl_wr       = '0;
    bb_valid     = 1'b0;
    bb_frame     = '0;

    results_file = $fopen("results.txt", "w");
    refine_file  = $fopen("refine.txt", "w");

    // mode
    fd           = $fopen("cfg.txt", "r");
    if (fd == 0) $fatal(1, "cfg.txt missing");
    for (int i = 0; i < NumModeFields; i++) begin
      code = $fscanf(fd, "%d", values[i]);
      if (code != 1) $fatal(1, "cfg.txt field %0d unreadable", i);
    end
    $fclose(fd);
    fd = $fopen("refine_cfg.txt", "r");
    if (fd == 0) $fatal(1, "refine_cfg.txt missing");
    code = $fscanf(fd, "%d %d", refine_win, ring_log2);
    if (code != 2) $fatal(1, "refine_cfg.txt unreadable");
    $fclose(fd);

    trials             = values[0];
    frames             = values[1];
    mode.nco_word      = values[2];
    mode.cic_ratio     = 7'(values[3]);
    mode.cic_shift     = 5'(values[4]);
    mode.pre_len       = 13'(values[5]);
    mode.post_len      = 13'(values[6]);
    mode.det_theta     = 16'(values[7]);
    mode.det_hold      = 12'(values[8]);
    mode.l_nom         = 24'(values[9]);
    mode.post_margin   = 16'(values[10]);
    mode.osr_log2      = 2'(values[11]);
    mode.n_log2        = 4'(values[12]);
    mode.cp_mode       = values[13][0];
    mode.lg            = 13'(values[14]);
    mode.lpc           = 13'(values[15]);
    mode.d0            = 24'(values[16]);
    mode.nblk          = 16'(values[17]);
    mode.rs_taps       = 7'(values[18]);
    mode.sweep_delay   = values[19];
    mode.pilot_k0      = 13'(values[20]);
    mode.pilot_dp_log2 = 4'(values[21]);
    mode.pilot_count   = 12'(values[22]);
    mode.s_max         = 6'(values[23]);
    mode.omp_o_log2    = 2'(values[24]);
    mode.omp_eta       = 16'(values[25]);
    mode.cfo_start     = 16'(values[26]);
    mode.cfo_step      = 16'(values[27]);
    mode.cfo_count     = 6'(values[28]);
    mode.cfo_refine    = 4'(values[29]);
    mode.det_mask      = '1;
    mode.hydro_mask    = '1;
    mode.modulation    = ModQpsk;
    mode.llr_gain      = 16'h0100;
    mode.health_log2   = 5'd10;
    mode.clip_level    = 24'h7F_FF00;
    mode.clip_limit    = 16'hFFFF;
    mode.refine_enable = 1'b1;
    mode.refine_win    = 12'(refine_win);
    mode.ring_base     = RingBase;
    mode.ring_log2     = 5'(ring_log2);
    pace               = (int'(mode.pre_len) + 7) / 8 + (int'(mode.post_len) + 7) / 8 + 8;

    // Each trial gets 2 M cycles for its pass on top of the frames, about three times the pass.
    max_cycles         = longint'(frames) * pace + longint'(trials) * 2_000_000 + 4_000_000;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // references and resampler prototype
    fd = $fopen("tbl.txt", "r");
    if (fd == 0) $fatal(1, "tbl.txt missing");
    code = $fscanf(fd, "%d", count);
    for (int i = 0; i < count; i++) begin
      code = $fscanf(fd, "%d %d %d %d", table_id, bank, addr, data);
      if (code != 4) $fatal(1, "tbl.txt line %0d unreadable", i);
      @(negedge clk);
      tbl_wr.valid    = 1'b1;
      tbl_wr.table_id = table_e'(table_id);
      tbl_wr.bank     = 1'(bank);
      tbl_wr.addr     = 14'(addr);
      tbl_wr.data     = 32'(data);
    end
    $fclose(fd);
    @(negedge clk);
    tbl_wr = '0;
    repeat (10) @(negedge clk);
    enable = 1'b1;
    repeat (10) @(negedge clk);

    // baseband frames at a fixed pace the correlator can follow
    frames_fd = $fopen("frames.hex", "r");
    if (frames_fd == 0) $fatal(1, "frames.hex missing");
    for (int f = 0; f < frames; f++) begin
      for (int c = 0; c < NumCh; c++) begin
        code = $fscanf(frames_fd, "%h", words[c]);
        if (code != 1) $fatal(1, "frames.hex frame %0d unreadable", f);
      end
      @(negedge clk);
      bb_valid       = 1'b1;
      bb_frame.index = frame_idx_t'(longint'(f));
      for (int c = 0; c < NumCh; c++) begin
        bb_frame.sample[c].re = words[c][31:16];
        bb_frame.sample[c].im = words[c][15:0];
      end
      @(negedge clk);
      bb_valid = 1'b0;
      repeat (pace - 2) @(negedge clk);
    end
    $fclose(frames_fd);

    // The last postamble is closed by the tail, but its pass only starts once the
    // ring writer has committed the postamble span.
    idle = 0;
    while (completions < trials && idle < 4_000_000) begin
      @(negedge clk);
      idle++;
    end
    repeat (20) @(negedge clk);

    // SUMMARY
    if (completions != trials) begin
      $display("expected %0d completions, saw %0d", trials, completions);
      errors++;
    end
    // A packet without a postamble completes without a pass, and check.py counts it.
    if (answers != passes || first_blocks != passes || completed_ok != passes) begin
      $display("%0d passes, %0d answers and %0d first blocks for %0d good completions", passes,
               answers, first_blocks, completed_ok);
      errors++;
    end
    if (abort_seen || no_peaks != 0 || span_errors != 0 || ring_drops != 0) begin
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
    $fclose(results_file);
    $fclose(refine_file);
    if (errors == 0) begin
      $display("%0d jobs refined, %0d completed", passes, completions);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // PROTOCOL CHECKS
  always @(posedge clk) begin
    if (rst_n && cpl_valid && cpl_ready && cpl.status != StatusOk) begin
      $display("completion with status %0d at frame %0d", cpl.status, commit_ptr);
    end
  end

  // No block command may be offered while the pass runs.
  assert property (@(posedge clk) disable iff (!rst_n) refine_busy |-> !(|cmd_valid))
  else $error("block command offered during the refinement pass");

  for (genvar s = 0; s < NumStages; s++) begin : g_stage_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     cmd_valid[s] && !cmd_ready[s] |=> cmd_valid[s] && $stable(
        cmd[s]
    ))
    else $error("stage %0d command changed before it was taken", s);
  end

endmodule
