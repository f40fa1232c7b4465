// Doppler arithmetic of the sequencer against exact rationals in check.py.
bit running = selected("seq_doppler");

initial
  if (running) begin
    int              file_in;
    int              file_out;
    int              fields;
    int unsigned     cases;
    longint unsigned t_pre;
    longint unsigned t_post;
    int unsigned     l_nom;
    int unsigned     osr_log2;
    int unsigned     n_log2;
    int unsigned     lg;
    int unsigned     lpc;
    int unsigned     d0;
    int unsigned     nblk;
    int unsigned     nco;
    int unsigned     cic;
    int unsigned     sweep;
    int unsigned     taps;
    eu_job_t         started;
    int              wait_count;
    int              latency_max;

    start_test();
    u_watchdog.set_limit(90_000);
    file_in  = $fopen("cases.hex", "r");
    file_out = $fopen("results.txt", "w");
    if (file_in == 0 || file_out == 0) begin
      fail("cannot open the case or result file");
      finish_test();
    end

    cases = 0;
    latency_max = 0;
    while (!$feof(
        file_in
    )) begin
      fields = $fscanf(
          file_in,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h\n",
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
          taps
      );
      if (fields != 13) break;

      mode             = default_mode();
      mode.l_nom       = 24'(l_nom);
      mode.osr_log2    = 2'(osr_log2);
      mode.n_log2      = 4'(n_log2);
      mode.lg          = 13'(lg);
      mode.lpc         = 13'(lpc);
      mode.d0          = 24'(d0);
      mode.nblk        = 16'(nblk);
      mode.nco_word    = nco;
      mode.cic_ratio   = 7'(cic);
      mode.sweep_delay = sweep;
      mode.rs_taps     = 7'(taps);
      mode.rs_bank     = cases[0];

      send_event(DetPreamble, cases[0], TimeWidth'(t_pre));
      wait_cycles(3);
      send_event(DetPostamble, cases[0], TimeWidth'(t_post));

      wait_count = 0;
      while (!job_active && wait_count < 2000) begin
        @(posedge clk);
        wait_count++;
      end
      if (!job_active) fail($sformatf("case %0d did not start", cases));
      if (wait_count > latency_max) latency_max = wait_count;
      @(posedge clk);
      started = job;
      if (started.mode != mode) fail("mode snapshot differs");
      if (started.scratch_base != desc.scratch_addr - 40'h10_0000)
        fail("scratch address not taken from the descriptor");

      // The job is aborted at once, so only the arithmetic is exercised here.
      host_abort <= 1'b1;
      @(posedge clk);
      host_abort <= 1'b0;
      cases++;
      wait_completions(cases, 5000);
      if (cpl_log.size() != cases || cpl_log[$].status != StatusAborted)
        fail("aborted completion missing");

      $fwrite(file_out, "%h %h %h %h %h %h %h %h %h\n", started.status, started.ratio,
              started.rs_step, started.cd_step_in, started.cd_step_out, started.t_pre,
              started.t_post, started.rs_start, started.claim_end);
      wait_cycles(8);
    end
    $fclose(file_in);
    $fclose(file_out);
    if (cases == 0) fail("no cases read");
    $display("%0d cases written, postamble to job start at most %0d cycles", cases, latency_max);
    finish_test();
  end
