// A long packet followed at once by a short one, whose job waits for the long one's.
module tb;
  eu_tb_env #(.WatchdogCycles(30_000_000)) env ();

  /* verilator lint_off UNUSEDPARAM */
  `include "eu_reg_map.svh"
  /* verilator lint_on UNUSEDPARAM */
  `include "eu_top_capture.svh"

  int unsigned            seed;
  logic            [15:0] jobs;
  longint unsigned        change_frame;
  bit                     reached;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    jobs = 16'(read_number("jobs.txt"));
    change_frame = read_number("change.txt");

    start_up_counted(20 + seed % 7);
    env.run_config("config.txt");
    env.adc.load("adc.hex");
    start_pinned();

    // the short mode waits as a pending commit until the long packet closes
    while (env.adc.frames_sent < change_frame) @(posedge env.clk);
    env.run_config("config_next.txt");

    env.wait_jobs(jobs, env.stimulus_cycles_left() + 16_000_000, reached);
    if (!reached) $display("tb: only part of the %0d jobs completed", jobs);
    env.run_dumps("dumps.txt");
    env.finish(reached);
  end
endmodule
