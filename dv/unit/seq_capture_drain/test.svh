// Capture stop judged against the burst that the ring writer holds once the capture has drained.
bit running = selected("seq_capture_drain");

longint unsigned frame = 64'd8_000_000;
int unsigned completions = 0;

// A mark reaches the completion well within this many cycles.
localparam int MarkBound = 400;

// The next packet starts at the first frame of this residue modulo 8 after the last one.
task automatic next_frame(input int unsigned residue);
  frame += 64'd40_000;
  frame = (frame & ~64'd7) + 64'(residue);
endtask

// One past the last frame of the postamble span at scale 1, with the filter margin.
function automatic longint unsigned span_end(input longint unsigned start_frame);
  return start_frame + longint'(mode.l_nom) + longint'(mode.post_len) + longint'(mode.refine_win)
         + 64'd4 + (longint'(mode.rs_taps) + 1) / 2 + 64'd4 + 64'd1;
endfunction

// One past the last frame that the blocks read without the pass, at scale 1.
function automatic longint unsigned block_end(input longint unsigned start_frame);
  longint unsigned outputs;
  outputs = longint'(mode.nblk) * ((64'd1 << mode.n_log2) + longint'(mode.lg)) - 1;
  return start_frame + (longint'(mode.d0) - (longint'(mode.lpc) << mode.osr_log2))
         + (outputs << mode.osr_log2) + (longint'(mode.rs_taps) + 1) / 2 + 64'd4 + 64'd1;
endfunction

// Start frame whose claim end falls on the given residue modulo 8.
function automatic int unsigned residue_for(input bit with_pass, input int unsigned end_residue);
  longint unsigned probe;
  probe = with_pass ? span_end(0) : block_end(0);
  return int'((64'(end_residue) + 64'd64 - (probe & 64'd7)) & 64'd7);
endfunction

task automatic send_frame(input longint unsigned index);
  @(posedge clk);
  frame_valid <= 1'b1;
  frame_index <= FrameIdxWidth'(index);
  @(posedge clk);
  frame_valid <= 1'b0;
endtask

// A frame that left the capture after the stop. The pending level falls with it, as the
// capture's does in the cycle after its output.
task automatic send_late_frame(input longint unsigned index);
  @(posedge clk);
  frame_valid <= 1'b1;
  frame_index <= FrameIdxWidth'(index);
  @(posedge clk);
  frame_valid   <= 1'b0;
  frame_pending <= 1'b0;
endtask

task automatic set_capture(input logic enable);
  @(posedge clk);
  capture_off <= !enable;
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

task automatic expect_claim_end(input string what, input longint unsigned value);
  if (longint'(job.claim_end) != value)
    fail($sformatf("%s: claim end %0d, expected %0d", what, job.claim_end, value));
endtask

// The queued job keeps its claim and does not complete for the given cycles.
task automatic expect_kept(input string what, input int cycles);
  for (int i = 0; i < cycles; i++) begin
    @(posedge clk);
    if (!claims_held) begin
      fail($sformatf("%s: claim released", what));
      break;
    end
  end
  if (cpl_log.size() != completions) fail($sformatf("%s: completed early", what));
endtask

// The mark comes two cycles after the capture is off with nothing pending, and the release
// reaches the protection pointer three cycles after that.
task automatic expect_release(input string what);
  int n;
  n = 0;
  while (claims_held && n < 8) begin
    @(posedge clk);
    n++;
  end
  if (claims_held) fail($sformatf("%s: claim not released at the mark", what));
endtask

// Queued job without the pass, stopped with frames up to last_index out of the capture. With
// late_index above last_index that frame leaves the capture after the stop.
task automatic queued_stop(input string what, input int unsigned end_residue,
                           input longint offset_last, input longint offset_late,
                           input bit expect_mark);
  longint unsigned claim_end;

  mode.refine_enable = 1'b0;
  next_frame(residue_for(1'b0, end_residue));
  claim_end  = block_end(frame);
  commit_ptr = FrameIdxWidth'(claim_end - 32);
  send_packet(1'b0, frame);
  expect_claim_end(what, claim_end);
  if (job_active) fail($sformatf("%s: started before its frames were committed", what));
  send_frame(longint'(claim_end) + offset_last);
  if (offset_late > offset_last) begin
    frame_pending <= 1'b1;
    set_capture(1'b0);
    expect_kept({what, ", frame still in the capture"}, int'($urandom_range(20, 150)));
    send_late_frame(longint'(claim_end) + offset_late);
  end else begin
    set_capture(1'b0);
  end

  if (expect_mark) begin
    expect_release(what);
    expect_status(what, StatusCaptureGap, 0, MarkBound);
  end else begin
    expect_kept(what, 200);
    commit_ptr = FrameIdxWidth'(claim_end - 1);
    expect_kept({what, ", commit one frame short"}, 200);
    commit_ptr = FrameIdxWidth'(claim_end);
    wait_cycles(5);
    if (!job_active) fail($sformatf("%s: no start with the commit at the claim end", what));
    expect_status(what, StatusOk, int'(mode.nblk), 20_000);
  end
  expect_idle(what);
  set_capture(1'b1);
  commit_ptr = 48'h7fff_ffff_ffff;
endtask

// Job whose pass is running, stopped with its span out of the capture up to last_index.
task automatic pass_stop(input string what, input int unsigned end_residue,
                         input longint offset_last, input longint offset_late,
                         input bit expect_mark);
  longint unsigned claim_end;
  int unsigned     aborts_before;

  mode.refine_enable = 1'b1;
  next_frame(residue_for(1'b1, end_residue));
  claim_end          = span_end(frame);
  u_refine.min_delay = 1_500;
  u_refine.max_delay = 1_500;
  aborts_before      = u_refine.aborts_seen;
  commit_ptr         = FrameIdxWidth'(frame + longint'(mode.l_nom) + 64);
  send_packet(1'b0, frame);
  send_frame(longint'(claim_end) + offset_last);
  wait_pass_taken(what);
  expect_claim_end(what, claim_end);
  if (offset_late > offset_last) begin
    frame_pending <= 1'b1;
    set_capture(1'b0);
    wait_cycles(int'($urandom_range(20, 150)));
    if (job_abort || cpl_log.size() != completions)
      fail($sformatf("%s: stopped while a frame was still in the capture", what));
    send_late_frame(longint'(claim_end) + offset_late);
  end else begin
    set_capture(1'b0);
  end
  commit_ptr = FrameIdxWidth'(claim_end);

  if (expect_mark) begin
    expect_status(what, StatusCaptureGap, 0, MarkBound);
    if (u_refine.aborts_seen != aborts_before + 1) fail($sformatf("%s: pass not stopped", what));
  end else begin
    expect_status(what, StatusOk, int'(mode.nblk), 20_000);
    if (u_refine.aborts_seen != aborts_before) fail($sformatf("%s: pass stopped", what));
  end
  expect_idle(what);
  set_capture(1'b1);
  commit_ptr = 48'h7fff_ffff_ffff;
endtask

initial
  if (running) begin
    longint unsigned claim_end;

    start_test();
    u_watchdog.set_limit(400_000);
    set_stub_delays(2, 12);
    mode.refine_win        = 12'd288;
    mode.post_len          = 13'd512;
    u_refine.ready_percent = 100;

    // CLAIM END AT THE CAPTURE END
    queued_stop("queued, claim end at the capture end", 0, 2, 0, 1'b0);
    pass_stop("pass, claim end at the capture end", 0, 2, 0, 1'b0);

    // LAST BURST COMPLETED BY A FRAME AFTER THE STOP
    queued_stop("queued, last burst completed after the stop", 0, -2, -1, 1'b0);
    pass_stop("pass, last burst completed after the stop", 0, -2, -1, 1'b0);

    // CLAIM END ONE ABOVE THE CAPTURE END
    queued_stop("queued, claim end one above the capture end", 1, 1, 0, 1'b1);
    pass_stop("pass, claim end one above the capture end", 1, 1, 0, 1'b1);

    // LATE FRAME SHORT OF THE LAST BURST
    queued_stop("queued, late frame short of the last burst", 0, -3, -2, 1'b1);
    pass_stop("pass, late frame short of the last burst", 0, -3, -2, 1'b1);

    // RESUME BEFORE THE CAPTURE HAS DRAINED
    // The job needs frames taken after the resume, so it reads across the stop.
    mode.refine_enable = 1'b0;
    next_frame(residue_for(1'b0, 0));
    claim_end  = block_end(frame);
    commit_ptr = FrameIdxWidth'(claim_end - 32);
    send_packet(1'b0, frame);
    send_frame(claim_end - 10);
    frame_pending <= 1'b1;
    set_capture(1'b0);
    wait_cycles(int'($urandom_range(5, 60)));
    set_capture(1'b1);
    wait_cycles(int'($urandom_range(1, 40)));
    send_late_frame(claim_end - 9);
    for (longint unsigned index = claim_end - 8; index < claim_end + 8; index++) begin
      send_frame(index);
    end
    commit_ptr = FrameIdxWidth'(claim_end + 8);
    expect_status("resume before the drain", StatusCaptureGap, 0, MarkBound + 100);
    expect_idle("resume before the drain");
    commit_ptr = 48'h7fff_ffff_ffff;

    // the next job with the pass is clean
    mode.refine_enable = 1'b1;
    u_refine.min_delay = 20;
    u_refine.max_delay = 80;
    next_frame(0);
    send_packet(1'b0, frame);
    expect_status("clean job", StatusOk, int'(mode.nblk), 20_000);
    expect_idle("clean job");

    if (u_refine.accepted != u_refine.answered) fail("a taken request was never answered");
    finish_test();
  end
