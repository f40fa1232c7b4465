// Mode change committed during one packet and applied before the next.
module tb;
  eu_tb_env #(.WatchdogCycles(12_000_000)) env ();

  /* verilator lint_off UNUSEDPARAM */
  `include "eu_reg_map.svh"
  /* verilator lint_on UNUSEDPARAM */
  `include "eu_top_capture.svh"

  int unsigned            seed;
  logic            [15:0] jobs;
  longint unsigned        change_frame;
  bit                     reached;
  bit                     ok;
  int                     fd;
  logic            [31:0] value;

  initial begin
    seed = 1;
    ok   = 1'b1;
    void'($value$plusargs("seed=%d", seed));
    fd = $fopen("jobs.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d", jobs) != 1) $fatal(1, "tb: jobs.txt missing");
    $fclose(fd);
    fd = $fopen("change.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d", change_frame) != 1) $fatal(1, "tb: change.txt missing");
    $fclose(fd);

    start_up_counted(20 + seed % 7);
    env.run_config("config.txt");
    env.adc.load("adc.hex");
    start_pinned();

    // the next mode goes in while packet 0 is open, so it stays pending until its end
    while (env.adc.frames_sent < change_frame) @(posedge env.clk);
    env.run_config("config_next.txt");

    env.wait_jobs(jobs, env.stimulus_cycles_left() + 1_000_000, reached);
    if (!reached) $display("tb: only part of the %0d jobs completed", jobs);

    // the rest of the stimulus must open no further packet
    env.adc.wait_done();
    repeat (200_000) @(posedge env.clk);
    env.host.read_ok(EuRegDescHead, value);
    if (value[EuDescHeadIndexLsb+:EuDescHeadIndexWidth] != jobs) begin
      $display("tb: descriptor head at %0d, a packet was found that was not sent",
               value[EuDescHeadIndexLsb+:EuDescHeadIndexWidth]);
      ok = 1'b0;
    end
    env.host.read_ok(EuRegRefLen + 12'(EuActiveDelta), value);
    if (value[EuRefLenPreLsb+:EuRefLenPreWidth] != 13'd256 ||
        value[EuRefLenPostLsb+:EuRefLenPostWidth] != 13'd256) begin
      $display("tb: active reference lengths %08h, the second mode was not applied", value);
      ok = 1'b0;
    end

    env.run_dumps("dumps.txt");
    env.finish(ok && reached);
  end
endmodule
