// Ring losses in the postamble span while the pass runs, and while a packet closes.
bit running = selected("seq_refine_overrun");

longint unsigned frame = 64'd4_000_000;
int unsigned completions = 0;

task automatic next_frame();
  frame += 64'd40_000;
endtask

// One past the last frame that the filter reads for the last postamble span output, which lies
// L_post + W_r - 1 outputs after t_post at scale 1.
function automatic longint unsigned span_end(input longint unsigned start_frame);
  return start_frame + longint'(mode.l_nom) + longint'(mode.post_len) + longint'(mode.refine_win)
         - 64'd1 + longint'(mode.rs_taps) / 2 + 64'd1;
endfunction

function automatic longint unsigned burst_of(input longint unsigned index);
  return index & ~64'd7;
endfunction

task automatic wait_pass_taken(input string what);
  int n;
  n = 0;
  while (!refine_busy && n < 5000) begin
    @(posedge clk);
    n++;
  end
  if (!refine_busy) fail($sformatf("%s: the pass was never started", what));
endtask

// The writer reports a lost burst as the committed pointer passes it.
task automatic drop_burst(input longint unsigned index);
  @(posedge clk);
  ring_drop       <= 1'b1;
  ring_drop_index <= FrameIdxWidth'(index);
  if (commit_ptr < FrameIdxWidth'(index + 8)) commit_ptr <= FrameIdxWidth'(index + 8);
  @(posedge clk);
  ring_drop <= 1'b0;
endtask

task automatic expect_status(input string what, input status_e status, input int unsigned blocks,
                             input int limit);
  completions++;
  wait_completions(completions, limit);
  if (cpl_log.size() != completions) begin
    fail($sformatf("%s: no completion", what));
    return;
  end
  if (cpl_log[$].status != status)
    fail($sformatf("%s: status %s, expected %s", what, cpl_log[$].status.name(), status.name()));
  if (cpl_log[$].blocks != 16'(blocks))
    fail($sformatf("%s: %0d blocks, expected %0d", what, cpl_log[$].blocks, blocks));
  wait_cycles(10);
  if (claims_held || protect_valid) fail($sformatf("%s: claim still held", what));
  if (refine_busy) fail($sformatf("%s: pass still busy", what));
endtask

initial
  if (running) begin
    int unsigned     commands_before;
    int unsigned     aborts_before;
    longint unsigned post_frame;

    start_test();
    u_watchdog.set_limit(100_000);
    set_stub_delays(2, 12);
    mode.refine_enable     = 1'b1;
    mode.refine_win        = 12'd288;
    mode.post_len          = 13'd512;

    // The pass runs for 2,000 to 2,500 cycles, long enough to meet every loss below while it
    // still owes reads of the postamble span.
    u_refine.ready_percent = 100;
    u_refine.min_delay     = 2000;
    u_refine.max_delay     = 2500;

    // DROP IN THE SPAN WHILE THE PASS RUNS
    post_frame             = frame + longint'(mode.l_nom);
    commit_ptr             = FrameIdxWidth'(post_frame + 64);
    commands_before        = commands_total;
    aborts_before          = u_refine.aborts_seen;
    send_packet(1'b0, frame);
    wait_pass_taken("drop in the span");
    if (!job_active) fail("drop in the span: the job did not start before the span was committed");
    wait_cycles($urandom_range(5, 200));
    drop_burst(burst_of(post_frame + 400));
    expect_status("drop in the span", StatusOverrun, 0, 400);
    if (commands_total != commands_before) fail("drop in the span: block commands issued");
    if (u_refine.aborts_seen != aborts_before + 1)
      fail("drop in the span: the pass was not stopped");
    next_frame();

    // RING ERROR WHILE THE PASS OWES THE SPAN
    post_frame = frame + longint'(mode.l_nom);
    commit_ptr = FrameIdxWidth'(post_frame + 64);
    commands_before = commands_total;
    send_packet(1'b1, frame);
    wait_pass_taken("ring error");
    wait_cycles($urandom_range(5, 200));
    @(posedge clk);
    ring_error <= 1'b1;
    @(posedge clk);
    ring_error <= 1'b0;
    expect_status("ring error in the span", StatusOverrun, 0, 400);
    if (commands_total != commands_before) fail("ring error: block commands issued");
    next_frame();

    // DROP IN THE LAST BURST OF THE SPAN
    post_frame = frame + longint'(mode.l_nom);
    commit_ptr = FrameIdxWidth'(post_frame + 64);
    send_packet(1'b0, frame);
    wait_pass_taken("last burst");
    drop_burst(burst_of(span_end(frame) - 1));
    expect_status("drop in the last burst of the span", StatusOverrun, 0, 400);
    next_frame();

    // DROP PAST THE SPAN
    // The first burst after the claim end is not read, so the job completes with every block.
    post_frame = frame + longint'(mode.l_nom);
    commit_ptr = FrameIdxWidth'(post_frame + 64);
    send_packet(1'b1, frame);
    wait_pass_taken("past the span");
    drop_burst(burst_of(span_end(frame) + 7));
    expect_status("drop past the span", StatusOk, int'(mode.nblk), 20_000);
    next_frame();

    // DROP AFTER THE PASS ANSWERED
    // The span is read, so a later drop below the old claim end is harmless.
    u_refine.min_delay = 100;
    u_refine.max_delay = 100;
    post_frame = frame + longint'(mode.l_nom);
    commit_ptr = FrameIdxWidth'(post_frame + 64);
    send_packet(1'b0, frame);
    wait_pass_taken("after the answer");
    while (refine_busy) @(posedge clk);
    wait_cycles(3);
    drop_burst(burst_of(post_frame + 400));
    expect_status("drop after the answer", StatusOk, int'(mode.nblk), 20_000);
    next_frame();
    commit_ptr = 48'h7fff_ffff_ffff;
    u_refine.min_delay = 20;
    u_refine.max_delay = 80;

    // DROPS WHILE A PACKET CLOSES
    // The claim is set 33 cycles after the preamble, and the close takes over 150 cycles.
    mode.refine_enable = 1'b0;
    commands_before = commands_total;
    send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
    wait_cycles(60);
    if (!claims_held) fail("closing drop: no claim for the open packet");
    send_event(DetPostamble, 1'b0, TimeWidth'({frame + longint'(mode.l_nom), 8'h00}));
    wait_cycles(20);
    if (!u_dut.any_closing) fail("closing drop: the packet is not closing");
    drop_burst(burst_of(frame + 1000));
    expect_status("drop while the packet closes", StatusOverrun, 0, 2000);
    if (commands_total != commands_before) fail("closing drop: block commands issued");
    next_frame();

    // Closed before its claim is set, so the drop waits for the claim.
    send_event(DetPreamble, 1'b1, TimeWidth'({frame, 8'h00}));
    wait_cycles(2);
    send_event(DetPostamble, 1'b1, TimeWidth'({frame + longint'(mode.l_nom), 8'h00}));
    wait_cycles(5);
    if (u_dut.protect_valid_o) fail("early drop: the claim is already set");
    drop_burst(burst_of(frame + 1000));
    expect_status("drop before the claim of a closing packet", StatusOverrun, 0, 2000);
    next_frame();

    // the next job is clean
    send_packet(1'b0, frame);
    expect_status("clean job", StatusOk, int'(mode.nblk), 20_000);

    if (u_refine.accepted != u_refine.answered) fail("a taken request was never answered");
    finish_test();
  end
