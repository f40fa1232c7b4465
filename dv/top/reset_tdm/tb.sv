// TDM reset alone in mid-packet: the open packet reports a capture gap and the next one decodes.
module tb;
  eu_tb_env #(
    .WatchdogCycles(40_000_000)
  ) env ();

  /* verilator lint_off UNUSEDPARAM */
  `include "eu_reg_map.svh"
  /* verilator lint_on UNUSEDPARAM */

  int unsigned     seed;
  logic [15:0]     jobs;
  longint unsigned reset_frame;
  int unsigned     reset_bits;
  longint unsigned ring_writes;
  bit              reached;
  bit              ok;
  int              fd;
  logic [31:0]     value;

  initial begin
    seed = 1;
    ok = 1'b1;
    void'($value$plusargs("seed=%d", seed));
    fd = $fopen("reset.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d %d", reset_frame, reset_bits) != 2) $fatal(1, "tb: reset.txt missing");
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
    ring_writes = env.proto.aw_count;
    env.tdm_reset(reset_bits);

    // APB in the first core cycle after the release
    env.host.read_expect(EuRegId, EuRegReset[0]);
    env.host.read_ok(EuRegCaptureGaps, value);
    if (value == 0) begin
      $display("tb: CAPTURE_GAPS still zero after a TDM reset");
      ok = 1'b0;
    end

    // the core kept writing while the TDM side was held
    if (env.proto.aw_count == ring_writes) begin
      $display("tb: no AXI write during or right after the TDM reset");
      ok = 1'b0;
    end

    env.wait_jobs(jobs, 36_000_000, reached);
    if (!reached) $display("tb: only part of the %0d jobs completed", jobs);
    env.run_dumps("dumps.txt");
    env.finish(ok && reached);
  end
endmodule
