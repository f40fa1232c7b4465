// TDM reset alone in mid-packet: the open packet reports a capture gap and the next one decodes.
module tb;
  eu_tb_env #(.WatchdogCycles(12_000_000)) env ();

  /* verilator lint_off UNUSEDPARAM */
  `include "eu_reg_map.svh"
  /* verilator lint_on UNUSEDPARAM */

  int unsigned            seed;
  logic            [15:0] jobs;
  longint unsigned        reset_frame;
  int unsigned            reset_bits;
  longint unsigned        ring_writes;
  bit                     reached;
  bit                     ok;
  int                     fd;
  logic            [31:0] value;
  logic            [31:0] pointer;
  longint unsigned        frames;

  initial begin
    seed = 1;
    ok   = 1'b1;
    void'($value$plusargs("seed=%d", seed));
    fd = $fopen("reset.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d %d", reset_frame, reset_bits) != 2)
      $fatal(1, "tb: reset.txt missing");
    $fclose(fd);
    fd = $fopen("jobs.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d", jobs) != 1) $fatal(1, "tb: jobs.txt missing");
    $fclose(fd);

    env.start_up(20 + seed % 7);
    env.run_config("config.txt");
    env.adc.load("adc.hex");
    env.adc.start();

    // TDM reset in mid-packet, core untouched
    while (env.adc.frames_sent < reset_frame) @(posedge env.clk);
    env.tdm_reset(reset_bits);

    // APB in the first core cycle after the release
    env.host.read_expect(EuRegId, EuRegReset[0]);
    env.host.read_ok(EuRegCaptureGaps, value);
    if (value == 0) begin
      $display("tb: CAPTURE_GAPS still zero after a TDM reset");
      ok = 1'b0;
    end

    // Capture resumes on the core side. No frame arrives while the TDM side is held, so the
    // ring writer may have nothing to write during the reset itself, and we look for its
    // bursts and a moving committed pointer over the next 24 frames instead.
    env.host.read_ok(EuRegCommitPtrLo, pointer);
    ring_writes = env.proto.aw_count;
    frames = env.adc.frames_total;
    while (env.adc.frames_total < frames + 24) @(posedge env.clk);
    env.host.read_ok(EuRegCommitPtrLo, value);
    if (env.proto.aw_count == ring_writes || value == pointer) begin
      $display("tb: ring writer idle after the TDM reset, pointer %08h then %08h", pointer, value);
      ok = 1'b0;
    end

    env.wait_jobs(jobs, env.stimulus_cycles_left() + 1_000_000, reached);
    if (!reached) $display("tb: only part of the %0d jobs completed", jobs);
    env.run_dumps("dumps.txt");
    env.finish(ok && reached);
  end
endmodule
