// Capture stops judged on the exact claim end, against G of the stop and the burst held after it.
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

// CLAIM ENDS
// At scale 1 every output lies on a whole frame. The filter reads floor(T/2) frames above the
// last output, so the claim end is one past that frame.
function automatic longint unsigned read_ahead();
  return longint'(mode.rs_taps) / 2;
endfunction

// The last span output lies L_post + W_r - 1 outputs after t_post.
function automatic longint unsigned span_end(input longint unsigned start_frame);
  return start_frame + longint'(mode.l_nom) + longint'(mode.post_len) + longint'(mode.refine_win)
         - 64'd1 + read_ahead() + 64'd1;
endfunction

// The last block output lies nblk (N + Lg) - 1 outputs after the first, at OSR frames each.
function automatic longint unsigned block_end(input longint unsigned start_frame);
  longint unsigned outputs;
  outputs = longint'(mode.nblk) * ((64'd1 << mode.n_log2) + longint'(mode.lg)) - 1;
  return start_frame + (longint'(mode.d0) - (longint'(mode.lpc) << mode.osr_log2))
         + (outputs << mode.osr_log2) + read_ahead() + 64'd1;
endfunction

// Start frame whose claim end falls on the given residue modulo 8.
function automatic int unsigned residue_for(input bit with_pass, input int unsigned end_residue);
  longint unsigned probe;
  probe = with_pass ? span_end(0) : block_end(0);
  return int'((64'(end_residue) + 64'd64 - (probe & 64'd7)) & 64'd7);
endfunction

// CHECKS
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
  if (job_active) fail($sformatf("%s: started before its frames were committed", what));
endtask

// The release reaches the protection pointer a few cycles after the mark.
task automatic expect_release(input string what);
  int n;
  n = 0;
  while (claims_held && n < 8) begin
    @(posedge clk);
    n++;
  end
  if (claims_held) fail($sformatf("%s: claim not released at the mark", what));
endtask

// A queued job that is left alone starts with the commit at its claim end and not one short.
task automatic expect_start_at(input string what, input longint unsigned claim_end);
  commit_ptr = FrameIdxWidth'(claim_end - 1);
  expect_kept({what, ", commit one frame short"}, 200);
  commit_ptr = FrameIdxWidth'(claim_end);
  wait_cycles(5);
  if (!job_active) fail($sformatf("%s: no start with the commit at the claim end", what));
endtask

// Cycle of the last record push and of the last resume.
longint push_cycle = 0;
longint resume_cycle = 0;
logic   capture_off_seen = 1'b0;

always @(posedge clk) begin
  capture_off_seen <= capture_off;
  if (u_dut.push) push_cycle <= longint'(cycle);
  if (capture_off_seen && !capture_off) resume_cycle <= longint'(cycle);
end

// CASES
// Queued job without the pass, stopped by a skip with G at offset_next from its claim end.
task automatic queued_skip(input string what, input int unsigned end_residue,
                           input longint offset_next, input bit expect_mark);
  longint unsigned claim_end;

  mode.refine_enable = 1'b0;
  next_frame(residue_for(1'b0, end_residue));
  claim_end  = block_end(frame);
  commit_ptr = FrameIdxWidth'(claim_end - 32);
  send_packet(1'b0, frame);
  expect_claim_end(what, claim_end);
  if (job_active) fail($sformatf("%s: started before its frames were committed", what));
  stop_capture(longint'(claim_end) + offset_next, int'($urandom_range(1, 30)));

  // the job starts while capture is still off
  if (expect_mark) begin
    expect_release(what);
    expect_status(what, StatusCaptureGap, 0, MarkBound);
  end else begin
    expect_kept(what, 200);
    expect_start_at(what, claim_end);
    expect_status(what, StatusOk, int'(mode.nblk), 20_000);
  end
  expect_idle(what);
  set_capture(1'b1);
  commit_ptr = 48'h7fff_ffff_ffff;
  wait_cycles(20);
endtask

// Job whose pass is running, stopped by a skip with G at offset_next from its claim end.
task automatic pass_skip(input string what, input int unsigned end_residue,
                         input longint offset_next, input bit expect_mark);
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
  wait_pass_taken(what);
  expect_claim_end(what, claim_end);
  stop_capture(longint'(claim_end) + offset_next, int'($urandom_range(1, 30)));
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
  wait_cycles(20);
endtask

// Capture off and on again within one ADC frame, so nothing is discarded and no skip comes.
task automatic quick_resume();
  set_capture(1'b0);
  wait_cycles(int'($urandom_range(3, 17)));
  set_capture(1'b1);
endtask

// Packet whose postamble event comes after the skip and whose record is pushed after the
// resume, with G four frames above the postamble frame.
task automatic closed_across_resume(input string what, input bit with_pass, input bit expect_mark);
  longint unsigned post_frame;
  int unsigned     accepted_before;

  mode.refine_enable = with_pass;
  next_frame(0);
  post_frame      = frame + longint'(mode.l_nom);
  accepted_before = u_refine.accepted;
  send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
  wait_cycles(300);
  stop_capture(post_frame + 4, int'($urandom_range(1, 30)));
  wait_cycles(int'($urandom_range(1, 100)));
  send_event(DetPostamble, 1'b0, TimeWidth'({post_frame, 8'h00}));
  wait_cycles(int'($urandom_range(1, 20)));
  set_capture(1'b1);
  if (with_pass && span_end(frame) <= post_frame + 4)
    fail($sformatf("%s: the claim end is not above G", what));
  if (!with_pass && block_end(frame) > post_frame + 4)
    fail($sformatf("%s: the claim end is above G", what));
  if (expect_mark) begin
    expect_status(what, StatusCaptureGap, 0, MarkBound);
    if (u_refine.accepted != accepted_before) fail($sformatf("%s: a pass was requested", what));
  end else begin
    expect_status(what, StatusOk, int'(mode.nblk), 20_000);
  end
  if (push_cycle <= resume_cycle)
    fail($sformatf(
         "%s: record pushed in cycle %0d, before the resume in cycle %0d",
         what,
         push_cycle,
         resume_cycle
         ));
  expect_idle(what);
endtask

initial
  if (running) begin
    longint unsigned claim_end;
    longint unsigned post_frame;
    int unsigned     aborts_before;
    int unsigned     accepted_before;

    start_test();
    u_watchdog.set_limit(400_000);
    set_stub_delays(2, 12);
    mode.refine_win        = 12'd288;
    mode.post_len          = 13'd512;
    mode.rs_taps           = 7'(2 * $urandom_range(20, 4) + 1);
    u_refine.ready_percent = 100;

    // HELD BURST
    // With G anywhere in the burst that starts at the claim end, the job reads no held frame.
    queued_skip("queued, held burst at the claim end", 0, longint'($urandom_range(7, 0)), 1'b0);
    pass_skip("pass, held burst at the claim end", 0, longint'($urandom_range(7, 0)), 1'b0);
    queued_skip("queued, held burst one below the claim end", 1, longint'($urandom_range(6, 0)),
                1'b1);
    pass_skip("pass, held burst one below the claim end", 1, 0, 1'b1);
    queued_skip("queued, G one below the claim end", 4, -1, 1'b1);

    // A job whose last read lies a few frames below G and the held burst is decoded.
    queued_skip("queued, last read below the held burst", 7, 4, 1'b0);

    // A record pushed while the burst is held is judged as well. The short packet's claim ends
    // inside the held burst, but below G.
    mode.refine_enable = 1'b0;
    mode.l_nom         = 24'd3000;
    next_frame(residue_for(1'b0, 3));
    claim_end  = block_end(frame);
    post_frame = frame + longint'(mode.l_nom);
    commit_ptr = FrameIdxWidth'(claim_end - 32);
    send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
    wait_cycles(300);
    stop_capture(claim_end + 2, int'($urandom_range(1, 30)));
    if (post_frame >= claim_end + 2) fail("pushed while held: the postamble is not below G");
    wait_cycles(int'($urandom_range(1, 100)));
    send_event(DetPostamble, 1'b0, TimeWidth'({post_frame, 8'h00}));
    expect_status("pushed while held", StatusCaptureGap, 0, MarkBound);
    if (!capture_off) fail("pushed while held: capture resumed before the completion");
    expect_idle("pushed while held");
    set_capture(1'b1);
    commit_ptr = 48'h7fff_ffff_ffff;
    mode.l_nom = 24'd20000;
    wait_cycles(20);

    // QUICK RESUME WITHOUT A SKIP
    // The frames the job still needs come after the resume with no break.
    mode.refine_enable = 1'b0;
    next_frame(0);
    claim_end          = block_end(frame);
    commit_ptr         = FrameIdxWidth'(claim_end - 40);
    capture_next_index = FrameIdxWidth'(claim_end - 30);
    send_packet(1'b0, frame);
    quick_resume();
    expect_kept("queued, quick resume", 200);
    expect_start_at("queued, quick resume", claim_end);
    expect_status("queued, quick resume", StatusOk, int'(mode.nblk), 20_000);
    expect_idle("queued, quick resume");

    mode.refine_enable = 1'b1;
    next_frame(0);
    claim_end          = span_end(frame);
    u_refine.min_delay = 1_500;
    u_refine.max_delay = 1_500;
    aborts_before      = u_refine.aborts_seen;
    commit_ptr         = FrameIdxWidth'(frame + longint'(mode.l_nom) + 64);
    capture_next_index = FrameIdxWidth'(frame + longint'(mode.l_nom) + 70);
    send_packet(1'b0, frame);
    wait_pass_taken("pass, quick resume");
    quick_resume();
    commit_ptr = FrameIdxWidth'(claim_end);
    expect_status("pass, quick resume", StatusOk, int'(mode.nblk), 20_000);
    if (u_refine.aborts_seen != aborts_before) fail("pass, quick resume: pass stopped");
    expect_idle("pass, quick resume");
    commit_ptr = 48'h7fff_ffff_ffff;

    // PACKET CLOSED ACROSS A RESUME
    // The postamble span of the pass reaches past G, the blocks alone do not.
    u_refine.min_delay = 20;
    u_refine.max_delay = 80;
    closed_across_resume("closed across a resume, with the pass", 1'b1, 1'b1);
    closed_across_resume("closed across a resume, without the pass", 1'b0, 1'b0);

    // CAPTURE GAP
    // A queued job with the pass that reads G is marked at the gap and gives its claim back.
    mode.refine_enable = 1'b1;
    next_frame(0);
    post_frame      = frame + longint'(mode.l_nom);
    accepted_before = u_refine.accepted;
    commit_ptr      = FrameIdxWidth'(post_frame);
    send_packet(1'b0, frame);
    expect_kept("queued pass job, gap", 50);
    capture_gap(post_frame + 10);
    expect_release("queued pass job, gap");
    expect_status("queued pass job, gap", StatusCaptureGap, 0, MarkBound);
    if (u_refine.accepted != accepted_before) fail("queued pass job, gap: a pass was requested");
    expect_idle("queued pass job, gap");
    commit_ptr = 48'h7fff_ffff_ffff;

    // A packet that is closing at the gap completes CAPTURE_GAP.
    next_frame(0);
    post_frame      = frame + longint'(mode.l_nom);
    accepted_before = u_refine.accepted;
    send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
    wait_cycles(300);
    send_event(DetPostamble, 1'b0, TimeWidth'({post_frame, 8'h00}));
    wait_cycles(int'($urandom_range(1, 40)));
    if (!u_dut.any_closing) fail("closing packet, gap: the record was pushed before the gap");
    capture_gap(post_frame + 10);
    expect_status("closing packet, gap", StatusCaptureGap, 0, MarkBound);
    if (u_refine.accepted != accepted_before) fail("closing packet, gap: a pass was requested");
    expect_idle("closing packet, gap");

    // A queued job without the pass whose last read is G is marked, one whose reads all lie
    // below G is left alone, and so is a closing one.
    mode.refine_enable = 1'b0;
    next_frame(0);
    claim_end  = block_end(frame);
    commit_ptr = FrameIdxWidth'(claim_end - 32);
    send_packet(1'b0, frame);
    capture_gap(claim_end - 1);
    expect_release("queued job reading G, gap");
    expect_status("queued job reading G, gap", StatusCaptureGap, 0, MarkBound);
    expect_idle("queued job reading G, gap");
    commit_ptr = 48'h7fff_ffff_ffff;

    mode.refine_enable = 1'b0;
    next_frame(0);
    claim_end  = block_end(frame);
    commit_ptr = FrameIdxWidth'(claim_end - 32);
    send_packet(1'b0, frame);
    capture_gap(claim_end);
    expect_kept("queued job below G, gap", 200);
    expect_start_at("queued job below G, gap", claim_end);
    expect_status("queued job below G, gap", StatusOk, int'(mode.nblk), 20_000);
    expect_idle("queued job below G, gap");
    commit_ptr = 48'h7fff_ffff_ffff;

    next_frame(0);
    post_frame = frame + longint'(mode.l_nom);
    send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
    wait_cycles(300);
    send_event(DetPostamble, 1'b0, TimeWidth'({post_frame, 8'h00}));
    wait_cycles(int'($urandom_range(1, 10)));
    if (!u_dut.any_closing)
      fail("closing packet below G, gap: the record was pushed before the gap");
    capture_gap(post_frame + 10);
    expect_status("closing packet below G, gap", StatusOk, int'(mode.nblk), 20_000);
    expect_idle("closing packet below G, gap");

    // OPEN PACKET AT A RESUME
    // Open across a skip and its resume, the packet completes CAPTURE_GAP although its claim
    // ends below G. Open across a quick resume, it is decoded.
    next_frame(0);
    post_frame = frame + longint'(mode.l_nom);
    send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
    wait_cycles(300);
    stop_capture(post_frame + 200, int'($urandom_range(1, 30)));
    wait_cycles(int'($urandom_range(10, 200)));
    set_capture(1'b1);
    wait_cycles(50);
    send_event(DetPostamble, 1'b0, TimeWidth'({post_frame, 8'h00}));
    expect_status("open at a resume after a skip", StatusCaptureGap, 0, 2000);
    expect_idle("open at a resume after a skip");

    next_frame(0);
    post_frame = frame + longint'(mode.l_nom);
    send_event(DetPreamble, 1'b1, TimeWidth'({frame, 8'h00}));
    wait_cycles(300);
    quick_resume();
    wait_cycles(50);
    send_event(DetPostamble, 1'b1, TimeWidth'({post_frame, 8'h00}));
    expect_status("open at a quick resume", StatusOk, int'(mode.nblk), 20_000);
    expect_idle("open at a quick resume");

    // SKIP IN THE RESUME CYCLE
    // The skip of the last discarded frame can come in the cycle that capture_off falls, and
    // it is a stop all the same. The queued job whose span reads G and the packet open across
    // the stop complete CAPTURE_GAP. The open packet's blocks end below G, so only its being
    // open at the resume marks it.
    mode.refine_enable = 1'b1;
    next_frame(0);
    post_frame = frame + longint'(mode.l_nom);
    commit_ptr = FrameIdxWidth'(post_frame);
    send_packet(1'b0, frame);
    mode.refine_enable = 1'b0;
    send_event(DetPreamble, 1'b1, TimeWidth'({frame + 64'd5_000, 8'h00}));
    if (block_end(frame + 64'd5_000) > post_frame + 50)
      fail("skip in the resume cycle: the open packet's blocks reach G");
    wait_cycles(100);
    set_capture(1'b0);
    wait_cycles(int'($urandom_range(5, 50)));
    @(posedge clk);
    capture_off        <= 1'b0;
    capture_skip       <= 1'b1;
    capture_next_index <= FrameIdxWidth'(post_frame + 50);
    @(posedge clk);
    capture_skip <= 1'b0;
    expect_status("queued job, skip in the resume cycle", StatusCaptureGap, 0, MarkBound);
    wait_cycles(50);
    send_event(DetPostamble, 1'b1, TimeWidth'({frame + 64'd5_000 + longint'(mode.l_nom), 8'h00}));
    expect_status("open packet, skip in the resume cycle", StatusCaptureGap, 0, 2000);
    expect_idle("skip in the resume cycle");
    commit_ptr = 48'h7fff_ffff_ffff;

    // the next job with the pass is clean
    mode.refine_enable = 1'b1;
    next_frame(0);
    send_packet(1'b0, frame);
    expect_status("clean job", StatusOk, int'(mode.nblk), 20_000);
    expect_idle("clean job");

    if (u_refine.accepted != u_refine.answered) fail("a taken request was never answered");
    finish_test();
  end
