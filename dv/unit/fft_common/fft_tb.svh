// Job-driven testbench body shared by the FFT engine tests.
module tb;
  import eu_pkg::*;

  localparam int unsigned MaxJobs = 256;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned Half = 5;  // half clock period

  // PLUSARGS
  int unsigned seed;
  int unsigned in_stall;  // percent of cycles without in_valid
  int unsigned out_stall;  // percent of cycles without out_ready
  int unsigned cmd_gap;  // idle cycles before a command, at most
  int unsigned reset_at;  // cycle of a mid-run reset, 0 for none
  int unsigned reset_jitter;  // random extra cycles before that reset
  bit          check_period;
  int unsigned min_contested;  // grants that both clients competed for

  // DUT
  logic        clk;
  logic        rst_n;
  eu_fft_req_t req                                                     [NumPorts];
  eu_fft_rsp_t rsp                                                     [NumPorts];

  eu_fft #(
      .Cfg      (EuCfgDefault),
      .fft_req_t(eu_fft_req_t),
      .fft_rsp_t(eu_fft_rsp_t)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .a_req_i(req[0]),
      .a_rsp_o(rsp[0]),
      .b_req_i(req[1]),
      .b_rsp_o(rsp[1])
  );

  initial begin
    clk = 1'b0;
    forever #Half clk = !clk;
  end

  // JOBS
  int     num_jobs;
  int     job_client    [MaxJobs];
  int     job_log2n     [MaxJobs];
  int     job_inverse   [MaxJobs];
  int     job_phase     [MaxJobs];  // 0 runs before the reset, 1 after it
  int     job_offset    [MaxJobs];
  int     job_done      [MaxJobs];
  longint job_last_cycle[MaxJobs];
  int     sample_re     [     ];
  int     sample_im     [     ];
  int     errors;
  longint cycle;
  int     out_file;
  bit     halted        [      2];  // a phase cut short by the reset

  task automatic read_jobs();
    int fd;
    int total;
    int count;
    fd = $fopen("jobs.txt", "r");
    if (fd == 0) begin
      $fatal(1, "jobs.txt missing");
    end
    num_jobs = 0;
    total = 0;
    while (!$feof(
        fd
    ) && num_jobs < MaxJobs) begin
      count = $fscanf(
          fd,
          "%d %d %d %d\n",
          job_client[num_jobs],
          job_log2n[num_jobs],
          job_inverse[num_jobs],
          job_phase[num_jobs]
      );
      if (count != 4) begin
        break;
      end
      job_offset[num_jobs] = total;
      total += 1 << job_log2n[num_jobs];
      num_jobs++;
    end
    $fclose(fd);
    sample_re = new[total];
    sample_im = new[total];
    fd = $fopen("in.txt", "r");
    if (fd == 0) begin
      $fatal(1, "in.txt missing");
    end
    for (int i = 0; i < total; i++) begin
      if ($fscanf(fd, "%d %d\n", sample_re[i], sample_im[i]) != 2) begin
        $fatal(1, "in.txt holds %0d of %0d samples", i, total);
      end
    end
    $fclose(fd);
    $display("%0d jobs, %0d samples", num_jobs, total);
  endtask

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // CLIENT INPUT SIDE
  task automatic drive_inputs(int port, int phase);
    for (int j = 0; j < num_jobs; j++) begin
      int points;
      int sent;
      if (job_client[j] != port || job_phase[j] != phase) begin
        continue;
      end
      points = 1 << job_log2n[j];
      repeat ($urandom_range(cmd_gap, 0)) @(negedge clk);
      req[port].cmd_valid   = 1'b1;
      req[port].cmd_log2n   = 4'(job_log2n[j]);
      req[port].cmd_inverse = job_inverse[j][0];
      forever begin
        #(Half - 1);
        if (halted[phase]) begin
          return;
        end
        if (rsp[port].cmd_ready) begin
          break;
        end
        @(negedge clk);
      end
      @(negedge clk);
      req[port].cmd_valid = 1'b0;
      req[port].cmd_log2n = 4'($urandom);
      sent = 0;
      while (sent < points) begin
        if (!req[port].in_valid) begin
          req[port].in_valid = !chance(in_stall);
        end
        req[port].in_data.re = 18'(sample_re[job_offset[j]+sent]);
        req[port].in_data.im = 18'(sample_im[job_offset[j]+sent]);
        #(Half - 1);
        if (halted[phase]) begin
          return;
        end
        if (req[port].in_valid && rsp[port].in_ready) begin
          sent++;
          @(negedge clk);
          req[port].in_valid = 1'b0;
        end else begin
          @(negedge clk);
        end
      end
    end
  endtask

  // CLIENT OUTPUT SIDE
  task automatic collect_outputs(int port, int phase);
    for (int j = 0; j < num_jobs; j++) begin
      int points;
      int got;
      int exponent;
      if (job_client[j] != port || job_phase[j] != phase) begin
        continue;
      end
      points = 1 << job_log2n[j];
      got = 0;
      exponent = 0;
      while (got < points) begin
        req[port].out_ready = !chance(out_stall);
        #(Half - 1);
        if (halted[phase]) begin
          return;
        end
        if (rsp[port].out_valid && req[port].out_ready) begin
          if (got == 0) begin
            exponent = int'(rsp[port].out_exp);
          end else if (int'(rsp[port].out_exp) != exponent) begin
            $error("job %0d: exponent changed at point %0d", j, got);
            errors++;
          end
          if (rsp[port].out_last != (got == points - 1)) begin
            $error("job %0d: out_last %0b at point %0d of %0d", j, rsp[port].out_last, got, points);
            errors++;
          end
          if (phase == 1) begin
            $fwrite(out_file, "%0d %0d %0d %0d %0d\n", j, got, int'(rsp[port].out_data.re),
                    int'(rsp[port].out_data.im), exponent);
          end
          if (rsp[port].out_last) begin
            job_last_cycle[j] = cycle;
          end
          got++;
        end
        @(negedge clk);
      end
      job_done[j] = 1;
    end
    req[port].out_ready = !chance(out_stall);
  endtask

  // MONITORS
  // The engine registers each command before it arbitrates and registers the grant, so
  // cmd_ready comes in the third cycle of a request at the earliest, and a competing request
  // counts only once it was raised two cycles before the grant shows.
  localparam int unsigned CmdLatency = 3;

  int last_grant;
  int contested;
  int cmd_age    [NumPorts];  // cycles that cmd_valid has been high

  always @(posedge clk) cycle <= cycle + 1;

  eu_tb_watchdog #(.DefaultLimit(2_000_000)) u_watchdog (.clk_i(clk));

  // When both clients ask, the one granted less recently must win. Reset clears the history.
  initial begin
    last_grant = -1;
    contested  = 0;
    forever begin
      @(negedge clk);
      #(Half - 1);
      if (!rst_n) begin
        last_grant = -1;
        for (int port = 0; port < NumPorts; port++) begin
          cmd_age[port] = 0;
          if (rsp[port].cmd_ready || rsp[port].in_ready || rsp[port].out_valid) begin
            $error("port %0d handshakes during reset", port);
            errors++;
          end
        end
      end else begin
        for (int port = 0; port < NumPorts; port++) begin
          cmd_age[port] = req[port].cmd_valid ? cmd_age[port] + 1 : 0;
          if (rsp[port].cmd_ready && cmd_age[port] < int'(CmdLatency)) begin
            $error("cmd_ready on port %0d in cycle %0d of its request", port, cmd_age[port]);
            errors++;
          end
          if (rsp[port].cmd_ready && !req[port].cmd_valid) begin
            $error("cmd_ready on port %0d without a request", port);
            errors++;
          end
          if (rsp[port].out_valid && rsp[1-port].out_valid) begin
            $error("both ports show out_valid");
            errors++;
          end
        end
        for (int port = 0; port < NumPorts; port++) begin
          if (req[port].cmd_valid && rsp[port].cmd_ready) begin
            if (cmd_age[1-port] >= int'(CmdLatency)) begin
              contested++;
              if (last_grant == port) begin
                $error("port %0d granted twice in a row while port %0d waited", port, 1 - port);
                errors++;
              end
            end
            last_grant = port;
          end
        end
      end
    end
  end

  // PHASES
  task automatic run_phase(int phase);
    fork
      drive_inputs(0, phase);
      drive_inputs(1, phase);
      collect_outputs(0, phase);
      collect_outputs(1, phase);
    join
  endtask

  task automatic idle_ports();
    for (int port = 0; port < NumPorts; port++) begin
      req[port] = '0;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("in_stall=%d", in_stall)) in_stall = 0;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 0;
    if (!$value$plusargs("cmd_gap=%d", cmd_gap)) cmd_gap = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_jitter=%d", reset_jitter)) reset_jitter = 0;
    if (!$value$plusargs("min_contested=%d", min_contested)) min_contested = 0;
    check_period = $test$plusargs("check_period");
    void'($urandom(seed));
    if (reset_at != 0) begin
      reset_at += $urandom_range(reset_jitter, 0);
      $display("reset at cycle %0d", reset_at);
    end
    errors = 0;
    cycle  = 0;
    idle_ports();
    read_jobs();
    halted[0] = 1'b0;
    halted[1] = 1'b0;
    for (int j = 0; j < num_jobs; j++) begin
      job_done[j] = 0;
      job_last_cycle[j] = 0;
    end
    out_file = $fopen("out.txt", "w");

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Reset in mid-run, then a port access in the first cycle after it.
    if (reset_at != 0) begin
      fork
        run_phase(0);
      join_none
      wait (cycle >= longint'(reset_at));
      halted[0] = 1'b1;
      repeat (2) @(negedge clk);
      rst_n = 1'b0;
      idle_ports();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      for (int j = 0; j < num_jobs; j++) begin
        if (job_phase[j] == 0 && job_done[j] != 0) begin
          $error("job %0d finished before the reset at cycle %0d", j, reset_at);
          errors++;
        end
      end
    end
    run_phase(1);
    $fclose(out_file);

    // Nothing may be left for either client once every job has returned.
    repeat (20) @(negedge clk);
    #(Half - 1);
    for (int port = 0; port < NumPorts; port++) begin
      if (rsp[port].out_valid) begin
        $error("port %0d shows out_valid with no job outstanding", port);
        errors++;
      end
    end

    if (check_period) begin
      int fd;
      fd = $fopen("cycles.txt", "w");
      for (int j = 1; j < num_jobs; j++) begin
        if (job_log2n[j] == job_log2n[j-1] && job_client[j] == job_client[j-1]) begin
          longint period;
          int limit;
          period = job_last_cycle[j] - job_last_cycle[j-1];
          limit  = (7 << job_log2n[j]) / 4 + 100;
          $display("N %0d: %0d cycles per transform, limit %0d", 1 << job_log2n[j], period, limit);
          $fwrite(fd, "%0d %0d %0d\n", 1 << job_log2n[j], period, limit);
          if (period > longint'(limit)) begin
            $error("N %0d took %0d cycles per transform, limit %0d", 1 << job_log2n[j], period,
                   limit);
            errors++;
          end
        end
      end
      $fclose(fd);
    end

    if (contested < int'(min_contested)) begin
      $error("only %0d contested grants, expected at least %0d", contested, min_contested);
      errors++;
    end
    $display("contested grants %0d, cycles %0d", contested, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
