// Refinement pass sequencing and the scale recomputed from refined times, checked in check.py.
bit          running = selected("seq_refine");

// FIRST BLOCK OF EACH JOB
eu_job_t     first_cmd_job;
eu_job_t     cpl_job;
bit          first_cmd_seen = 1'b0;
int unsigned responses_seen = 0;
int unsigned responses_at_first_cmd = 0;
int unsigned no_peak_pulses = 0;

// Cycles from the pass's answer to the run state, 3 in the sequencer's encoding.
int          rescale_cycles = -1;
int          rescale_max = 0;

always @(posedge clk)
  if (running) begin
    if (rst_n) begin
      if (refine_rsp_valid && refine_rsp.status == RefineOk) rescale_cycles <= 0;
      else if (rescale_cycles >= 0 && int'(u_dut.job_state) == 3) begin
        if (rescale_cycles > rescale_max) rescale_max <= rescale_cycles;
        rescale_cycles <= -1;
      end else if (rescale_cycles >= 0) rescale_cycles <= rescale_cycles + 1;
    end
  end

always @(posedge clk)
  if (running) begin
    if (rst_n) begin
      if (refine_rsp_valid) responses_seen <= responses_seen + 1;
      if (refine_no_peak) no_peak_pulses <= no_peak_pulses + 1;
      if (cpl_valid && cpl_ready) cpl_job <= job;
      if (cmd_valid[0] && cmd_ready[0] && !first_cmd_seen) begin
        first_cmd_seen <= 1'b1;
        first_cmd_job <= job;
        responses_at_first_cmd <= responses_seen;
      end
    end
  end

initial
  if (running) begin
    int file_in;
    int file_out;
    int fields;
    int unsigned cases;
    longint unsigned t_pre, t_post, r_pre, r_post;
    int unsigned l_nom, osr_log2, n_log2, lg, lpc, d0, nblk, nco, cic, sweep, taps;
    int unsigned post_len, win, enable, status, skip, low, held;
    bit pass_expected;
    eu_job_t started;
    int unsigned requests_before;
    int unsigned no_peak_before;
    int wait_count;

    start_test();
    u_watchdog.set_limit(120_000);
    set_stub_delays(2, 10);
    u_refine.min_delay = 5;
    u_refine.max_delay = 60;
    file_in = $fopen("cases.hex", "r");
    file_out = $fopen("results.txt", "w");
    if (file_in == 0 || file_out == 0) begin
      fail("cannot open the case or result file");
      finish_test();
    end

    cases = 0;
    while (!$feof(
        file_in
    )) begin
      fields = $fscanf(
          file_in,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          t_pre,
          t_post,
          l_nom,
          osr_log2,
          n_log2,
          lg,
          lpc,
          d0,
          nblk,
          nco,
          cic,
          sweep,
          taps,
          post_len,
          win,
          enable,
          status,
          r_pre,
          r_post,
          skip,
          low,
          held
      );
      if (fields != 22) break;
      pass_expected      = enable != 0 && skip == 0;

      mode               = default_mode();
      mode.l_nom         = 24'(l_nom);
      mode.osr_log2      = 2'(osr_log2);
      mode.n_log2        = 4'(n_log2);
      mode.lg            = 13'(lg);
      mode.lpc           = 13'(lpc);
      mode.d0            = 24'(d0);
      mode.nblk          = 16'(nblk);
      mode.nco_word      = nco;
      mode.cic_ratio     = 7'(cic);
      mode.sweep_delay   = sweep;
      mode.rs_taps       = 7'(taps);
      mode.post_len      = 13'(post_len);
      mode.refine_enable = enable[0];
      mode.refine_win    = 12'(win);

      if (pass_expected) begin
        u_refine.plan_status.push_back(refine_status_e'(status));
        u_refine.plan_t_pre.push_back(TimeWidth'(r_pre));
        u_refine.plan_t_post.push_back(TimeWidth'(r_post));
      end
      requests_before = u_refine.accepted;
      no_peak_before  = no_peak_pulses;
      first_cmd_seen  = 1'b0;
      responses_seen  = 0;

      send_event(DetPreamble, cases[0], TimeWidth'(t_pre));
      wait_cycles(3);
      send_event(DetPostamble, cases[0], TimeWidth'(t_post));

      wait_count = 0;
      while (!job_active && wait_count < 2000) begin
        @(posedge clk);
        wait_count++;
      end
      if (!job_active) fail($sformatf("case %0d did not start", cases));
      @(posedge clk);
      started = job;

      // The first block command ends the pass. A job whose first block would read below
      // frame 0 completes with no block instead.
      wait_count = 0;
      while (!first_cmd_seen && cpl_done_count == cases && wait_count < 5000) begin
        @(posedge clk);
        wait_count++;
      end
      if (held != 0) begin
        wait_completions(cases + 1, 20_000);
        if (first_cmd_seen) fail($sformatf("case %0d issued a block", cases));
        first_cmd_job = cpl_job;
      end else if (!first_cmd_seen) begin
        fail($sformatf("case %0d issued no block", cases));
      end

      if (pass_expected) begin
        if (u_refine.accepted != requests_before + 1)
          fail($sformatf("case %0d: %0d pass requests", cases, u_refine.accepted - requests_before
               ));
        else if (u_refine.requests[$] != started)
          fail($sformatf("case %0d: the pass saw another job record", cases));
        if (held == 0 && responses_at_first_cmd != 1)
          fail($sformatf("case %0d: first block before the pass answered", cases));
        else if (held != 0 && responses_seen != 1)
          fail($sformatf("case %0d: completion before the pass answered", cases));
      end else if (u_refine.accepted != requests_before) begin
        fail($sformatf("case %0d: pass requested while disabled or skipped", cases));
      end
      if ((no_peak_pulses - no_peak_before)
        != ((enable != 0 && !(held != 0 && skip != 0)
             && (status == 1 || skip != 0 || low != 0)) ? 1 : 0))
        fail($sformatf("case %0d: %0d no-peak reports", cases, no_peak_pulses - no_peak_before));
      if (first_cmd_job.mode != mode) fail($sformatf("case %0d: mode snapshot differs", cases));

      if (held == 0) begin
        host_abort <= 1'b1;
        @(posedge clk);
        host_abort <= 1'b0;
      end
      cases++;
      wait_completions(cases, 20_000);
      if (cpl_log.size() != cases
        || cpl_log[$].status != ((held != 0) ? StatusOverrun : StatusAborted))
        fail($sformatf(
             "case %0d: %s completion missing", cases - 1, (held != 0) ? "overrun" : "aborted"));
      else if (cpl_log[$].ratio != first_cmd_job.ratio || cpl_log[$].t_pre != first_cmd_job.t_pre)
        fail($sformatf("case %0d: completion does not report the refined values", cases - 1));

      $fwrite(file_out, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
              started.status, started.ratio, started.rs_step, started.cd_step_in,
              started.cd_step_out, started.t_pre, started.t_post, started.rs_start,
              started.claim_end, first_cmd_job.status, first_cmd_job.ratio, first_cmd_job.rs_step,
              first_cmd_job.cd_step_in, first_cmd_job.cd_step_out, first_cmd_job.t_pre,
              first_cmd_job.t_post, first_cmd_job.rs_start, first_cmd_job.claim_end,
              u_refine.accepted - requests_before, no_peak_pulses - no_peak_before, first_cmd_seen);
      wait_cycles(8);
      if (claims_held) fail($sformatf("case %0d: claim held after the completion", cases - 1));
    end
    $fclose(file_in);
    $fclose(file_out);
    if (cases == 0) fail("no cases read");
    $display("%0d cases written, answer to first block at most %0d cycles", cases, rescale_max);
    finish_test();
  end
