// Core reset, with the memory, in the middle of a write burst; then a packet decodes.
module tb;
  eu_tb_env #(.WatchdogCycles(12_000_000)) env ();

  /* verilator lint_off UNUSEDPARAM */
  `include "eu_reg_map.svh"
  /* verilator lint_on UNUSEDPARAM */

  int unsigned            seed;
  logic            [15:0] jobs;
  longint unsigned        reset_frame;
  int unsigned            reset_cycles;
  longint unsigned        release_cycle;
  longint unsigned        first_aw;
  longint unsigned        quiet_aw;
  longint unsigned        quiet_w;
  longint unsigned        quiet_ar;
  bit                     reached;
  bit                     ok;
  int                     fd;

  initial begin
    seed = 1;
    ok   = 1'b1;
    void'($value$plusargs("seed=%d", seed));
    fd = $fopen("reset.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d %d", reset_frame, reset_cycles) != 2)
      $fatal(1, "tb: reset.txt missing");
    $fclose(fd);
    fd = $fopen("jobs.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d", jobs) != 1) $fatal(1, "tb: jobs.txt missing");
    $fclose(fd);

    env.start_up(20 + seed % 7);
    env.run_config("config.txt");
    env.adc.load("adc.hex");
    env.adc.start();

    // wait for packet 0's job, then for a W burst that is part way through
    while (env.adc.frames_sent < reset_frame) @(posedge env.clk);
    for (int i = 0; i < 200_000; i++) begin
      @(posedge env.clk);
      if (env.proto.w_beats > 0 && env.axi_req.w_valid) break;
    end
    if (env.proto.w_beats == 0) begin
      $display("tb: no W burst in flight to cut, the reset lands between bursts");
      ok = 1'b0;
    end
    $display("tb: core reset after beat %0d of a W burst at cycle %0d", env.proto.w_beats,
             env.cycle);
    env.core_reset(reset_cycles);

    // APB in the first cycle out of reset
    release_cycle = env.cycle;
    quiet_aw = env.proto.aw_count;
    quiet_w = env.proto.w_count;
    quiet_ar = env.proto.ar_count;
    env.host.read_expect(EuRegId, EuRegReset[0]);
    env.host.read_expect(EuRegCtrl, EuRegReset[2]);
    // The checker forgets open transactions at the reset, so a survivor shows up as traffic.
    // With capture off and no descriptor posted the port must stay quiet until the host
    // sets the block up again. The wait is twelve whole frames, a multiple of 2R, because the
    // time of the capture enable sets the DDC decimation phase against the stimulus, and a
    // wait of whole 2R-frame groups leaves that phase where the setup alone puts it.
    repeat (int'(12.0 * 128.0 * env.adc.half_period / 3.0ns)) @(posedge env.clk);
    if (env.proto.aw_count != quiet_aw || env.proto.w_count != quiet_w || env.proto.ar_count != quiet_ar) begin
      $display("tb: AXI traffic after the reset before any setup, %0d AW %0d W %0d AR",
               env.proto.aw_count - quiet_aw, env.proto.w_count - quiet_w,
               env.proto.ar_count - quiet_ar);
      ok = 1'b0;
    end

    // set up again and decode packet 1
    first_aw = env.proto.aw_count;
    env.run_config("config_after.txt");
    env.wait_jobs(jobs, env.stimulus_cycles_left() + 1_000_000, reached);
    if (!reached) $display("tb: packet 1 was not completed after the reset");
    $display("tb: %0d write bursts since the release at cycle %0d", env.proto.aw_count - first_aw,
             release_cycle);
    env.run_dumps("dumps.txt");
    env.finish(ok && reached);
  end
endmodule
