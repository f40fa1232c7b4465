// TDM reset alone in mid-packet: the open packet reports a capture gap and the next one decodes.
module tb;
  eu_tb_env #(.WatchdogCycles(12_000_000)) env ();

  /* verilator lint_off UNUSEDPARAM */
  `include "eu_reg_map.svh"
  /* verilator lint_on UNUSEDPARAM */
  `include "eu_top_capture.svh"

  int unsigned            seed;
  logic            [15:0] jobs;
  longint unsigned        reset_frame;
  int unsigned            held_frames;
  longint unsigned        ring_writes;
  bit                     reached;
  bit                     ok;
  int                     fd;
  logic            [31:0] value;
  logic            [31:0] pointer;
  longint unsigned        frames;

  // rising edge of the bit clock that samples a frame sync
  task automatic wait_sync();
    do @(posedge env.tdm_bclk); while (!env.tdm_fsync);
  endtask

  initial begin
    seed = 1;
    ok   = 1'b1;
    void'($value$plusargs("seed=%d", seed));
    fd = $fopen("reset.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d %d", reset_frame, held_frames) != 2)
      $fatal(1, "tb: reset.txt missing");
    $fclose(fd);
    jobs = 16'(read_number("jobs.txt"));

    start_up_counted(20 + seed % 7);
    env.run_config("config.txt");
    env.adc.load("adc.hex");
    start_pinned();

    // TDM reset alone in mid-packet, core untouched, asserted on bit 32 of a frame
    while (env.adc.frames_sent < reset_frame) @(posedge env.clk);
    wait_sync();
    repeat (32) @(negedge env.tdm_bclk);
    env.tdm_rst_n = 1'b0;

    // Release on bit 62 of the last frame held. The next frame sync is then sampled on the third
    // rising edge after the release, the first one that the deserializer may take.
    repeat (held_frames) wait_sync();
    repeat (62) @(negedge env.tdm_bclk);
    env.tdm_rst_n = 1'b1;

    // APB in the first core cycle after the release
    env.host.read_expect(EuRegId, EuRegReset[0]);
    env.host.read_ok(EuRegCaptureGaps, value);
    if (value != 1) begin
      $display("tb: CAPTURE_GAPS %0d after one TDM reset", value);
      ok = 1'b0;
    end

    // Capture resumes on the core side. No frame arrives while the TDM side is held, so the
    // ring writer may have nothing to write during the reset itself, and we look for its
    // bursts and a moving committed pointer over the next 40 frames instead, more than the
    // 32 ADC frames of one ring burst at R = 2.
    env.host.read_ok(EuRegCommitPtrLo, pointer);
    ring_writes = env.proto.aw_count;
    frames = env.adc.frames_total;
    while (env.adc.frames_total < frames + 40) @(posedge env.clk);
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
