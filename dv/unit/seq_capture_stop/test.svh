// Capture stopped before the frames of a running pass, of queued jobs or of open packets arrive.
bit running = selected("seq_capture_stop");

longint unsigned frame = 64'd4_000_000;
int unsigned completions = 0;

// Stops and resumes are at least this far apart from the completions they cause.
localparam int StopBound = 400;

task automatic next_frame();
  frame += 64'd40_000;
endtask

// One past the last frame that the filter reads for the last of L_post + 2 W_r span outputs,
// which lies L_post + W_r - 1 outputs after t_post at scale 1.
function automatic longint unsigned span_end(input longint unsigned start_frame);
  return start_frame + longint'(mode.l_nom) + longint'(mode.post_len) + longint'(mode.refine_win)
         - 64'd1 + longint'(mode.rs_taps) / 2 + 64'd1;
endfunction

// One past the last frame that the blocks read without the pass, at scale 1.
function automatic longint unsigned block_end(input longint unsigned start_frame);
  longint unsigned outputs;
  outputs = longint'(mode.nblk) * ((64'd1 << mode.n_log2) + longint'(mode.lg)) - 1;
  return start_frame + (longint'(mode.d0) - (longint'(mode.lpc) << mode.osr_log2))
         + (outputs << mode.osr_log2) + longint'(mode.rs_taps) / 2 + 64'd1;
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

// Capture stopped with the given frame the last one taken.
task automatic stop_after(input longint unsigned last_index);
  stop_capture(last_index + 1, int'($urandom_range(1, 20)));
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
endtask

task automatic expect_idle(input string what);
  wait_cycles(10);
  if (claims_held || protect_valid) fail($sformatf("%s: claim still held", what));
  if (refine_busy) fail($sformatf("%s: pass still busy", what));
endtask

initial
  if (running) begin
    int unsigned     commands_before;
    int unsigned     aborts_before;
    int unsigned     accepted_before;
    int unsigned     errors_before;
    longint unsigned post_frame;

    start_test();
    u_watchdog.set_limit(150_000);
    set_stub_delays(2, 12);
    mode.refine_enable     = 1'b1;
    mode.refine_win        = 12'd288;
    mode.post_len          = 13'd512;
    u_refine.ready_percent = 100;

    // STOP WHILE THE PASS WAITS FOR ITS SPAN
    // The stub stands in for a pass whose reads wait on the committed pointer, so it answers
    // only when the drain cuts it short.
    u_refine.min_delay     = 1_000_000;
    u_refine.max_delay     = 1_000_000;
    post_frame             = frame + longint'(mode.l_nom);
    commit_ptr             = FrameIdxWidth'(post_frame + 64);
    commands_before        = commands_total;
    aborts_before          = u_refine.aborts_seen;
    errors_before          = irq_count[IrqJobError];
    send_packet(1'b0, frame);
    wait_pass_taken("waiting pass");
    wait_cycles($urandom_range(5, 200));
    stop_after(post_frame + 69);
    expect_status("stop while the pass waits", StatusCaptureGap, 0, StopBound);
    expect_idle("stop while the pass waits");
    if (commands_total != commands_before) fail("waiting pass: block commands issued");
    if (u_refine.aborts_seen != aborts_before + 1) fail("waiting pass: the pass was not stopped");
    if (irq_count[IrqJobError] != errors_before + 1) fail("waiting pass: no job error interrupt");
    set_capture(1'b1);
    next_frame();

    // STOP WITH A PART-FILLED BURST IN THE SPAN
    // Every frame up to the claim end was taken, but the last of them wait in a burst that is
    // not full.
    u_refine.min_delay = 1_000_000;
    u_refine.max_delay = 1_000_000;
    if ((span_end(frame) & 64'd7) == 0) frame += 64'd3;
    post_frame = frame + longint'(mode.l_nom);
    commit_ptr = FrameIdxWidth'(post_frame + 64);
    send_packet(1'b1, frame);
    wait_pass_taken("part-filled burst");
    if ((span_end(frame) & 64'd7) == 0) fail("part-filled burst: the claim end is burst aligned");
    stop_after(span_end(frame) - 1);
    expect_status("stop with the span end in a held burst", StatusCaptureGap, 0, StopBound);
    expect_idle("part-filled burst");
    set_capture(1'b1);
    next_frame();

    // STOP AFTER THE SPAN WAS CAPTURED
    // The bursts of the span are still on their way to memory when capture stops, and the job
    // completes once they are committed.
    u_refine.min_delay = 300;
    u_refine.max_delay = 300;
    post_frame = frame + longint'(mode.l_nom);
    commit_ptr = FrameIdxWidth'(post_frame + 64);
    send_packet(1'b0, frame);
    wait_pass_taken("captured span");
    stop_after(((span_end(frame) + 7) & ~64'd7) + 3);
    wait_cycles(100);
    commit_ptr = FrameIdxWidth'((span_end(frame) + 7) & ~64'd7);
    expect_status("stop after the span was captured", StatusOk, int'(mode.nblk), 20_000);
    expect_idle("captured span");
    set_capture(1'b1);
    next_frame();
    u_refine.min_delay = 20;
    u_refine.max_delay = 80;

    // STOP WITH JOBS QUEUED
    // A job without the pass waits for its block reads and one with the pass for its span.
    // Both are marked at the stop, give their claims back and complete with no block.
    commands_before = commands_total;
    accepted_before = u_refine.accepted;
    mode.refine_enable = 1'b0;
    commit_ptr = FrameIdxWidth'(block_end(frame) - 32);
    send_packet(1'b0, frame);
    post_frame = frame;
    next_frame();
    mode.refine_enable = 1'b1;
    send_packet(1'b1, frame);
    next_frame();
    if (job_active) fail("queued jobs: a job started before its frames were committed");
    if (!claims_held) fail("queued jobs: no claim held");
    stop_after(block_end(post_frame) - 5);
    expect_status("queued job without the pass", StatusCaptureGap, 0, StopBound);
    expect_status("queued job with the pass", StatusCaptureGap, 0, StopBound);
    expect_idle("queued jobs");
    if (commands_total != commands_before) fail("queued jobs: block commands issued");
    if (u_refine.accepted != accepted_before) fail("queued jobs: a pass was requested");
    set_capture(1'b1);
    commit_ptr = 48'h7fff_ffff_ffff;

    // QUEUED JOB WHOSE FRAMES ARE ALL CAPTURED
    // The stop leaves a job alone when its claim ends below the held burst.
    mode.refine_enable = 1'b0;
    commit_ptr = FrameIdxWidth'(block_end(frame) - 32);
    send_packet(1'b0, frame);
    stop_after(((block_end(frame) + 7) & ~64'd7) + 9);
    wait_cycles(200);
    if (cpl_log.size() != completions) fail("captured job: completed before its frames");
    commit_ptr = FrameIdxWidth'(((block_end(frame) + 7) & ~64'd7) + 8);
    expect_status("queued job with its frames captured", StatusOk, int'(mode.nblk), 20_000);
    expect_idle("captured job");
    set_capture(1'b1);
    commit_ptr = 48'h7fff_ffff_ffff;
    next_frame();

    // OPEN PACKETS
    // A packet still open when capture resumes after a skip spans the stop. One that closes while
    // capture is off, with its frames in the ring, is decoded.
    send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
    stop_after(frame + longint'(mode.l_nom) + 200);
    wait_cycles(300);
    set_capture(1'b1);
    wait_cycles(50);
    send_event(DetPostamble, 1'b0, TimeWidth'({frame + longint'(mode.l_nom), 8'h00}));
    expect_status("packet open across a resume", StatusCaptureGap, 0, 2000);
    expect_idle("packet open across a resume");
    next_frame();

    send_event(DetPreamble, 1'b1, TimeWidth'({frame, 8'h00}));
    stop_after(frame + longint'(mode.l_nom) + 200);
    wait_cycles(100);
    send_event(DetPostamble, 1'b1, TimeWidth'({frame + longint'(mode.l_nom), 8'h00}));
    expect_status("packet closed while capture is off", StatusOk, int'(mode.nblk), 20_000);
    expect_idle("packet closed while capture is off");
    set_capture(1'b1);
    next_frame();

    // the next job with the pass is clean
    mode.refine_enable = 1'b1;
    send_packet(1'b0, frame);
    expect_status("clean job", StatusOk, int'(mode.nblk), 20_000);
    expect_idle("clean job");

    if (u_refine.accepted != u_refine.answered) fail("a taken request was never answered");
    finish_test();
  end
