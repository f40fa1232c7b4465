// CP blocks in BPSK, 16-QAM or 64-QAM, one modulation per seed.
module tb;
  eu_tb_env #(.WatchdogCycles(12_000_000)) env ();

  /* verilator lint_off UNUSEDPARAM */
  `include "eu_reg_map.svh"
  /* verilator lint_on UNUSEDPARAM */
  `include "eu_top_capture.svh"

  int unsigned        seed;
  logic        [15:0] jobs;
  bit                 reached;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    jobs = 16'(read_number("jobs.txt"));

    start_up_counted(20 + seed % 7);
    env.run_config("config.txt");
    env.adc.load("adc.hex");
    start_pinned();
    $display("tb: %0d ADC frames, %0d jobs expected", env.adc.frames.size(), jobs);

    env.wait_jobs(jobs, env.stimulus_cycles_left() + 1_000_000, reached);
    if (!reached) $display("tb: only part of the %0d jobs completed", jobs);
    env.run_dumps("dumps.txt");
    env.finish(reached);
  end
endmodule
