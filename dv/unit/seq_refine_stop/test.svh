// Abort, watchdog and AXI error while the refinement pass runs, each followed by a clean job.
bit              running = selected("seq_refine_stop");

longint unsigned frame = 64'd4_000_000;
int unsigned     completions = 0;

task automatic next_frame();
  frame += 64'd40_000;
endtask

task automatic wait_pass_taken(input string what);
  int n;
  n = 0;
  while (!refine_busy && n < 5000) begin
    @(posedge clk);
    n++;
  end
  if (!refine_busy) fail($sformatf("%s: the pass was never started", what));
endtask

// State of the sequencer when a stop arrived, 2 being the recomputation.
int stop_state = -1;

always @(posedge clk)
  if (running) begin
    if (rst_n && job_active && (host_abort || u_dut.watchdog_expired) && stop_state < 0)
      stop_state <= int'(u_dut.job_state);
  end

task automatic wait_answer(input string what);
  int n;
  n = 0;
  while (!refine_rsp_valid && n < 5000) begin
    @(posedge clk);
    n++;
  end
  if (!refine_rsp_valid) fail($sformatf("%s: the pass never answered", what));
endtask

// Checks the completion of a stopped job and that it gave its claim back.
task automatic expect_stopped(input string what, input status_e status,
                              input int unsigned commands_before);
  completions++;
  wait_completions(completions, 20_000);
  if (cpl_log.size() != completions) begin
    fail($sformatf("%s: no completion", what));
    return;
  end
  if (cpl_log[$].status != status)
    fail($sformatf("%s: status %s, expected %s", what, cpl_log[$].status.name(), status.name()));
  if (cpl_log[$].blocks != 0) fail($sformatf("%s: %0d blocks reported", what, cpl_log[$].blocks));
  if (commands_total != commands_before) fail($sformatf("%s: block commands issued", what));
  wait_cycles(10);
  if (claims_held || protect_valid) fail($sformatf("%s: claim still held", what));
  if (refine_busy) fail($sformatf("%s: pass still busy", what));
endtask

task automatic expect_clean(input string what);
  send_packet(1'b0, frame);
  next_frame();
  completions++;
  wait_completions(completions, 60_000);
  if (cpl_log.size() != completions || cpl_log[$].status != StatusOk
      || cpl_log[$].blocks != mode.nblk) begin
    fail($sformatf("%s: the next job did not complete", what));
  end
  wait_cycles(10);
  if (claims_held) fail($sformatf("%s: claim held after the clean job", what));
endtask

initial
  if (running) begin
    int unsigned commands_before;
    int unsigned aborts_before;
    int unsigned accepted_before;
    int unsigned errors_before;

    start_test();
    u_watchdog.set_limit(30_000);
    set_stub_delays(2, 12);
    mode.refine_enable = 1'b1;
    mode.refine_win    = 12'd288;
    mode.post_len      = 13'd512;

    // HOST ABORT WHILE THE PASS RUNS
    u_refine.min_delay = 600;
    u_refine.max_delay = 900;
    commands_before    = commands_total;
    aborts_before      = u_refine.aborts_seen;
    errors_before      = irq_count[IrqJobError];
    send_packet(1'b0, frame);
    next_frame();
    wait_pass_taken("abort");
    wait_cycles($urandom_range(5, 300));
    host_abort <= 1'b1;
    @(posedge clk);
    host_abort <= 1'b0;
    expect_stopped("abort during the pass", StatusAborted, commands_before);
    if (u_refine.aborts_seen != aborts_before + 1) fail("the pass never saw the abort");
    if (irq_count[IrqJobError] != errors_before + 1) fail("no job error interrupt after abort");
    u_refine.min_delay = 20;
    u_refine.max_delay = 80;
    expect_clean("after the abort");

    // HOST ABORT BEFORE THE PASS TAKES THE REQUEST
    u_refine.ready_percent = 0;
    commands_before = commands_total;
    accepted_before = u_refine.accepted;
    send_packet(1'b1, frame);
    next_frame();
    wait_cycles(50);
    if (!job_active || !refine_req_valid) fail("request not waiting for the pass");
    host_abort <= 1'b1;
    @(negedge clk);
    // The request valid is a flop, so it still stands in the cycle of the abort.
    if (!refine_req_valid) fail("request withdrawn in the cycle of the abort");
    @(posedge clk);
    host_abort <= 1'b0;
    @(negedge clk);
    if (refine_req_valid) fail("request still offered after the abort");
    u_refine.ready_percent = 60;
    expect_stopped("abort before the request was taken", StatusAborted, commands_before);
    if (u_refine.accepted != accepted_before) fail("withdrawn request was taken");
    expect_clean("after the withdrawn request");

    // WATCHDOG EXPIRES DURING THE PASS
    mode.job_watchdog = 32'd400;
    u_refine.min_delay = 1500;
    u_refine.max_delay = 2000;
    commands_before = commands_total;
    aborts_before = u_refine.aborts_seen;
    send_packet(1'b0, frame);
    next_frame();
    expect_stopped("watchdog during the pass", StatusTimeout, commands_before);
    if (u_refine.aborts_seen != aborts_before + 1) fail("the pass was not stopped by the watchdog");
    mode.job_watchdog  = 32'd0;
    u_refine.min_delay = 20;
    u_refine.max_delay = 80;
    expect_clean("after the watchdog");

    // AXI ERROR ON THE RING READS OF THE PASS
    commands_before = commands_total;
    u_refine.plan_status.push_back(RefineAxiError);
    u_refine.plan_t_pre.push_back('0);
    u_refine.plan_t_post.push_back('0);
    send_packet(1'b1, frame);
    next_frame();
    expect_stopped("AXI error during the pass", StatusAxiError, commands_before);
    expect_clean("after the AXI error");

    // ABORTED ANSWER WITHOUT A STOP
    commands_before = commands_total;
    u_refine.plan_status.push_back(RefineAborted);
    u_refine.plan_t_pre.push_back('0);
    u_refine.plan_t_post.push_back('0);
    send_packet(1'b0, frame);
    next_frame();
    expect_stopped("aborted answer", StatusAborted, commands_before);
    expect_clean("after the aborted answer");

    // ABORT AFTER AN AXI ERROR IS ALREADY ON ITS WAY
    commands_before = commands_total;
    u_refine.plan_status.push_back(RefineAxiError);
    u_refine.plan_t_pre.push_back('0);
    u_refine.plan_t_post.push_back('0);
    u_refine.min_delay = 300;
    u_refine.max_delay = 400;
    send_packet(1'b0, frame);
    next_frame();
    wait_pass_taken("AXI error and abort");
    host_abort <= 1'b1;
    @(posedge clk);
    host_abort <= 1'b0;
    expect_stopped("abort after an AXI error", StatusAborted, commands_before);
    u_refine.min_delay = 20;
    u_refine.max_delay = 80;
    expect_clean("after the AXI error and abort");

    // STOPS WHILE THE SCALE IS RECOMPUTED
    // The pass answers after exactly 200 cycles and the recomputation takes over 100 more.
    u_refine.ready_percent = 100;
    u_refine.min_delay = 200;
    u_refine.max_delay = 200;
    mode.job_watchdog = 32'd260;
    stop_state = -1;
    commands_before = commands_total;
    aborts_before = u_refine.aborts_seen;
    send_packet(1'b1, frame);
    next_frame();
    expect_stopped("watchdog during the recomputation", StatusTimeout, commands_before);
    if (stop_state != 2) fail($sformatf("watchdog expired in state %0d", stop_state));
    if (u_refine.aborts_seen != aborts_before) fail("answered pass saw an abort");
    mode.job_watchdog = 32'd0;
    expect_clean("after the recomputation timeout");

    commands_before = commands_total;
    send_packet(1'b0, frame);
    next_frame();
    wait_answer("abort during the recomputation");
    wait_cycles(20);
    stop_state = -1;
    host_abort <= 1'b1;
    @(posedge clk);
    host_abort <= 1'b0;
    expect_stopped("abort during the recomputation", StatusAborted, commands_before);
    if (stop_state != 2) fail($sformatf("abort arrived in state %0d", stop_state));
    if (u_refine.aborts_seen != aborts_before) fail("answered pass saw an abort");
    u_refine.ready_percent = 60;
    u_refine.min_delay = 20;
    u_refine.max_delay = 80;
    expect_clean("after the recomputation abort");

    if (u_refine.accepted != u_refine.answered) fail("a taken request was never answered");
    finish_test();
  end
