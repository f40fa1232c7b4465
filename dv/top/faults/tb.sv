// Missing postamble, then a packet with one dead and one clipping hydrophone.
module tb;
  eu_tb_env #(.WatchdogCycles(12_000_000)) env ();

  int unsigned        seed;
  logic        [15:0] jobs;
  bit                 reached;
  int                 fd;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    fd = $fopen("jobs.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d", jobs) != 1) $fatal(1, "tb: jobs.txt missing");
    $fclose(fd);

    env.start_up(20 + seed % 7);
    env.run_config("config.txt");
    env.adc.load("adc.hex");
    env.adc.start();
    $display("tb: %0d ADC frames, %0d jobs expected", env.adc.frames.size(), jobs);

    env.wait_jobs(jobs, env.stimulus_cycles_left() + 1_000_000, reached);
    if (!reached) $display("tb: only part of the %0d jobs completed", jobs);
    env.run_dumps("dumps.txt");
    env.finish(reached);
  end
endmodule
