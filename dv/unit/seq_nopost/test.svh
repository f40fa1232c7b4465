// Record and completion of NO_POSTAMBLE jobs: detector preamble time, no postamble time, no scale.
bit running = selected("seq_nopost");

// A timeout or an unusable interval leaves the raw preamble time and zeros elsewhere.
task automatic expect_no_postamble(input eu_cpl_t got, input time_t t_pre, input string what);
  if (got.status != StatusNoPostamble) fail($sformatf("%s: status %s", what, got.status.name()));
  if (got.t_pre != t_pre)
    fail($sformatf("%s: t_pre %h, expected the detector's %h", what, got.t_pre, t_pre));
  if (got.t_post != '0) fail($sformatf("%s: t_post %h, expected 0", what, got.t_post));
  if (got.ratio != '0) fail($sformatf("%s: ratio %h, expected 0", what, got.ratio));
  if (got.blocks != '0) fail($sformatf("%s: %0d blocks, expected 0", what, got.blocks));
endtask

initial
  if (running) begin
    longint unsigned frame;
    time_t t_pre[4];
    time_t t_end[4];
    string what[4];
    int unsigned commands_before;

    start_test();
    u_watchdog.set_limit(7_000);
    set_stub_delays(5, 20);

    // A sweep correction and the pass would both change t_pre if the job had a scale.
    mode.sweep_delay = 32'sd5_000_000;
    frame = 64'd2_000_000 + 64'($urandom_range(1000, 0));
    for (int i = 0; i < 4; i++) begin
      t_pre[i] = TimeWidth'({frame, 8'h00}) + TimeWidth'($urandom_range(255, 0));
      frame += 64'd60_000;
    end

    // DetTimeout carries 256 times the last window position.
    what[0] = "timeout";
    t_end[0] = t_pre[0] + TimeWidth'(64'd256 * (64'(mode.l_nom) + 64'd300));
    // Postamble events whose interval gives a ratio below 1/2 and at 2.
    what[1] = "interval below L_nom / 2";
    t_end[1] = t_pre[1] + TimeWidth'(64'd128 * 64'(mode.l_nom) - 64'd1);
    what[2] = "interval of 2 L_nom";
    t_end[2] = t_pre[2] + TimeWidth'(64'd512 * 64'(mode.l_nom));
    what[3] = "timeout with the pass enabled";
    t_end[3] = t_pre[3] + TimeWidth'(64'd256 * 64'(mode.l_nom));

    commands_before = commands_total;
    for (int i = 0; i < 4; i++) begin
      mode.refine_enable = (i == 3);
      mode.refine_win = 12'd200;
      send_event(DetPreamble, i[0], t_pre[i]);
      wait_cycles(50);
      send_event((i == 1 || i == 2) ? DetPostamble : DetTimeout, i[0], t_end[i]);
      wait_cycles(400);
      if (job_log.size() != i + 1) begin
        fail($sformatf("%s: no job started", what[i]));
      end else begin
        if (job_log[i].t_pre != t_pre[i]) fail($sformatf("%s: record t_pre", what[i]));
        if (job_log[i].t_post != '0) fail($sformatf("%s: record t_post", what[i]));
      end
      wait_completions(i + 1, 20_000);
    end

    if (cpl_log.size() != 4) fail($sformatf("%0d completions, expected 4", cpl_log.size()));
    for (int i = 0; i < cpl_log.size() && i < 4; i++) begin
      expect_no_postamble(cpl_log[i], t_pre[i], what[i]);
    end
    if (commands_total != commands_before) fail("block command for a job with no postamble");
    if (u_refine.accepted != 0) fail("refinement request for a job with no postamble");
    if (irq_count[IrqNoPost] != 4)
      fail($sformatf("%0d NoPost interrupts, expected 4", irq_count[IrqNoPost]));
    wait_cycles(10);
    if (protect_valid) fail("claim left after the jobs");
    finish_test();
  end
