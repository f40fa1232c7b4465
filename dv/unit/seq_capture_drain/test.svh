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

// Cycle of the last skip or gap input, and of the mark and the abort that followed it.
longint  stop_cycle = -1;
longint  mark_cycle = -1;
longint  abort_cycle = -1;
status_e head_status_seen = StatusOk;
logic    job_abort_seen = 1'b0;

always @(posedge clk) begin
  head_status_seen <= u_dut.head_status;
  job_abort_seen   <= job_abort;
  if (capture_skip || health.gap) stop_cycle <= longint'(cycle);
  if (u_dut.head_valid && u_dut.head_status == StatusCaptureGap && head_status_seen == StatusOk)
    mark_cycle <= longint'(cycle);
  if (job_abort && !job_abort_seen) abort_cycle <= longint'(cycle);
end

// The queue takes a stop one cycle after its input and changes the status in the next. A
// running job sees the status in that cycle and raises job_abort one cycle later.
localparam longint MarkCycles = 2;
localparam longint AbortCycles = 3;

task automatic expect_mark_timing(input string what);
  if (mark_cycle - stop_cycle != MarkCycles)
    fail($sformatf(
         "%s: marked %0d cycles after the stop input, expected %0d",
         what,
         mark_cycle - stop_cycle,
         MarkCycles
         ));
endtask

task automatic expect_abort_timing(input string what);
  if (abort_cycle - stop_cycle != AbortCycles)
    fail($sformatf(
         "%s: job_abort %0d cycles after the stop input, expected %0d",
         what,
         abort_cycle - stop_cycle,
         AbortCycles
         ));
endtask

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
    expect_mark_timing(what);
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
    expect_abort_timing(what);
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

// Job whose pass is running, stopped by a capture gap with G at offset_next from its claim end.
task automatic pass_gap(input string what, input longint offset_next, input bit expect_mark);
  longint unsigned claim_end;
  int unsigned     aborts_before;

  mode.refine_enable = 1'b1;
  next_frame(0);
  claim_end          = span_end(frame);
  u_refine.min_delay = 1_500;
  u_refine.max_delay = 1_500;
  aborts_before      = u_refine.aborts_seen;
  commit_ptr         = FrameIdxWidth'(frame + longint'(mode.l_nom) + 64);
  send_packet(1'b0, frame);
  wait_pass_taken(what);
  expect_claim_end(what, claim_end);
  wait_cycles(int'($urandom_range(5, 200)));
  capture_gap(longint'(claim_end) + offset_next);
  commit_ptr = FrameIdxWidth'(claim_end);

  if (expect_mark) begin
    expect_status(what, StatusCaptureGap, 0, MarkBound);
    expect_abort_timing(what);
    if (u_refine.aborts_seen != aborts_before + 1) fail($sformatf("%s: pass not stopped", what));
  end else begin
    expect_status(what, StatusOk, int'(mode.nblk), 20_000);
    if (u_refine.aborts_seen != aborts_before) fail($sformatf("%s: pass stopped", what));
  end
  expect_idle(what);
  commit_ptr = 48'h7fff_ffff_ffff;
  u_refine.min_delay = 20;
  u_refine.max_delay = 80;
endtask

// STOP REACH
// Frames from G on that can still hold samples from before the stop.
localparam longint StopReach = 22;

// Frames the filter reads below an output.
function automatic longint read_back();
  return (longint'(mode.rs_taps) - 1) / 2;
endfunction

// First frame a job reads at scale 1, from the preamble span W_r outputs ahead of t_pre with
// the pass, else from the first block.
function automatic longint first_read(input longint start_frame);
  longint lowest;
  lowest = start_frame + longint'(mode.d0) - (longint'(mode.lpc) << mode.osr_log2);
  if (mode.refine_enable && start_frame - longint'(mode.refine_win) < lowest)
    lowest = start_frame - longint'(mode.refine_win);
  return lowest - read_back();
endfunction

// Start frame of a packet whose first read lies offset frames from G + StopReach.
function automatic longint unsigned start_for_read(input longint unsigned stop_index,
                                                   input longint offset);
  return longint'(stop_index) + StopReach + offset - first_read(0);
endfunction

function automatic longint unsigned claim_end_of(input longint unsigned start_frame);
  if (mode.refine_enable && span_end(start_frame) > block_end(start_frame))
    return span_end(start_frame);
  return block_end(start_frame);
endfunction

task automatic expect_opened(input string what, input longint unsigned start_frame,
                             input longint unsigned stop_index, input longint offset,
                             input bit expect_mark);
  int unsigned accepted_before;
  accepted_before = u_refine.accepted;
  if (first_read(start_frame) != longint'(stop_index) + StopReach + offset)
    fail($sformatf("%s: first read %0d, G %0d", what, first_read(start_frame), stop_index));
  if (claim_end_of(start_frame) <= stop_index)
    fail($sformatf("%s: the claim end is not above G", what));
  if (expect_mark) begin
    expect_status(what, StatusCaptureGap, 0, MarkBound);
    if (u_refine.accepted != accepted_before) fail($sformatf("%s: a pass was requested", what));
  end else begin
    expect_status(what, StatusOk, int'(mode.nblk), 20_000);
  end
  expect_idle(what);
endtask

// Packet opened after a stop, its first read offset frames from G + StopReach. A skip is
// followed by a resume before the open.
task automatic opened_after_stop(input string what, input bit with_pass, input bit use_gap,
                                 input longint offset, input bit expect_mark);
  longint unsigned stop_index;
  longint unsigned start_frame;

  mode.refine_enable = with_pass;
  next_frame(0);
  stop_index  = frame;
  start_frame = start_for_read(stop_index, offset);
  if (use_gap) begin
    capture_gap(stop_index);
  end else begin
    stop_capture(stop_index, int'($urandom_range(1, 30)));
    wait_cycles(int'($urandom_range(5, 50)));
    set_capture(1'b1);
  end
  wait_cycles(int'($urandom_range(1, 50)));
  send_packet(1'b0, start_frame);
  expect_opened(what, start_frame, stop_index, offset, expect_mark);
endtask

// Packet without the pass opened after a capture gap, its claim end end_offset frames from G.
task automatic opened_below_stop(input string what, input longint end_offset,
                                 input bit expect_mark);
  longint unsigned stop_index;
  longint unsigned start_frame;

  mode.refine_enable = 1'b0;
  next_frame(0);
  stop_index  = frame;
  start_frame = longint'(stop_index) + end_offset - longint'(block_end(0));
  capture_gap(stop_index);
  wait_cycles(int'($urandom_range(1, 50)));
  send_packet(1'b0, start_frame);
  if (block_end(start_frame) != longint'(stop_index) + end_offset)
    fail($sformatf("%s: claim end %0d, G %0d", what, block_end(start_frame), stop_index));
  if (expect_mark) expect_status(what, StatusCaptureGap, 0, MarkBound);
  else expect_status(what, StatusOk, int'(mode.nblk), 20_000);
  expect_idle(what);
endtask

// Packet with the pass whose first read lies offset frames from G + StopReach, opened in the
// cycle of a capture gap (cycles_before 0) or that many cycles before it.
task automatic opened_at_gap(input string what, input int cycles_before, input longint offset,
                             input bit expect_mark);
  longint unsigned stop_index;
  longint unsigned start_frame;

  mode.refine_enable = 1'b1;
  next_frame(0);
  stop_index  = frame;
  start_frame = start_for_read(stop_index, offset);
  @(posedge clk);
  det_evt       <= '0;
  det_evt.valid <= 1'b1;
  det_evt.kind  <= DetPreamble;
  det_evt.pkt   <= 1'b0;
  det_evt.t     <= TimeWidth'({start_frame, 8'h00});
  repeat (cycles_before) begin
    @(posedge clk);
    det_evt.valid <= 1'b0;
  end
  health.gap         <= 1'b1;
  capture_next_index <= FrameIdxWidth'(stop_index);
  @(posedge clk);
  det_evt.valid <= 1'b0;
  health.gap    <= 1'b0;
  wait_cycles(2);
  send_event(DetPostamble, 1'b0, TimeWidth'({start_frame + longint'(mode.l_nom), 8'h00}));
  wait_cycles(300);
  expect_opened(what, start_frame, stop_index, offset, expect_mark);
endtask

// Queued job without the pass whose record meets a capture gap with G at offset_next from its
// claim end, in the push cycle or in the cycle before it, when the estimator is done.
task automatic gap_at_push(input string what, input bit before_push, input longint offset_next,
                           input bit expect_mark);
  longint unsigned claim_end;

  mode.refine_enable = 1'b0;
  next_frame(0);
  claim_end  = block_end(frame);
  commit_ptr = FrameIdxWidth'(claim_end - 32);
  send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
  wait_cycles(300);
  send_event(DetPostamble, 1'b0, TimeWidth'({frame + longint'(mode.l_nom), 8'h00}));
  if (before_push) begin
    @(posedge clk iff u_dut.u_doppler_est.lead_next);
  end else begin
    @(posedge clk iff u_dut.est_done);
  end
  health.gap         <= 1'b1;
  capture_next_index <= FrameIdxWidth'(claim_end + offset_next);
  @(posedge clk);
  if (before_push ? !u_dut.est_done : !u_dut.push)
    fail($sformatf("%s: the gap missed its cycle", what));
  health.gap <= 1'b0;
  wait_cycles(5);
  expect_claim_end(what, claim_end);
  if (expect_mark) begin
    expect_release(what);
    expect_status(what, StatusCaptureGap, 0, MarkBound);
  end else begin
    expect_kept(what, 200);
    expect_start_at(what, claim_end);
    expect_status(what, StatusOk, int'(mode.nblk), 20_000);
  end
  expect_idle(what);
  commit_ptr = 48'h7fff_ffff_ffff;
endtask

// Two queued jobs without the pass that read the held burst but not G. The first is the head
// and is marked, and its completion is held back until capture resumes or, with resume_early
// clear, until the second has reached the head.
task automatic held_behind_head(input string what, input bit resume_early);
  longint unsigned first_end;
  longint unsigned second_end;
  longint unsigned second_frame;
  int unsigned     ready_before;

  mode.refine_enable = 1'b0;
  next_frame(residue_for(1'b0, 1));
  second_frame = frame + 2;
  first_end    = block_end(frame);
  second_end   = block_end(second_frame);
  commit_ptr   = FrameIdxWidth'(first_end - 32);
  send_packet(1'b0, frame);
  send_packet(1'b1, second_frame);
  if ((first_end & 64'd7) != 1 || second_end != first_end + 2)
    fail($sformatf("%s: claim ends %0d and %0d", what, first_end, second_end));

  ready_before      = cpl_ready_percent;
  cpl_ready_percent = 0;
  wait_cycles(2);
  stop_capture(first_end + 3, int'($urandom_range(1, 30)));
  wait_cycles(20);
  if (u_dut.head_status != StatusCaptureGap) fail($sformatf("%s: head not marked", what));
  if (!cpl_valid) fail($sformatf("%s: head completion not offered", what));
  if (resume_early) begin
    set_capture(1'b1);
    wait_cycles(int'($urandom_range(1, 20)));
  end
  cpl_ready_percent = ready_before;
  expect_status({what, ", head"}, StatusCaptureGap, 0, MarkBound);
  if (resume_early) begin
    expect_kept({what, ", second job"}, 200);
    expect_start_at({what, ", second job"}, second_end);
    expect_status({what, ", second job"}, StatusOk, int'(mode.nblk), 20_000);
  end else begin
    expect_release({what, ", second job"});
    expect_status({what, ", second job"}, StatusCaptureGap, 0, MarkBound);
    set_capture(1'b1);
  end
  expect_idle(what);
  commit_ptr = 48'h7fff_ffff_ffff;
  wait_cycles(20);
endtask

// Queued job without the pass that reads the held burst, with capture off and a capture gap
// but no skip, G at offset_next from the claim end.
task automatic gap_while_off(input string what, input int unsigned end_residue,
                             input longint offset_next, input bit expect_mark);
  longint unsigned claim_end;

  mode.refine_enable = 1'b0;
  next_frame(residue_for(1'b0, end_residue));
  claim_end  = block_end(frame);
  commit_ptr = FrameIdxWidth'(claim_end - 32);
  send_packet(1'b0, frame);
  set_capture(1'b0);
  wait_cycles(int'($urandom_range(1, 50)));
  capture_gap(claim_end + offset_next);
  if (expect_mark) begin
    expect_release(what);
    expect_mark_timing(what);
    expect_status(what, StatusCaptureGap, 0, MarkBound);
  end else begin
    expect_kept(what, 200);
    expect_start_at(what, claim_end);
    expect_status(what, StatusOk, int'(mode.nblk), 20_000);
  end
  if (!capture_off) fail($sformatf("%s: capture resumed before the completion", what));
  expect_idle(what);
  set_capture(1'b1);
  commit_ptr = 48'h7fff_ffff_ffff;
  wait_cycles(20);
endtask

// Queued job without the pass that reads the held burst but not G, and an open packet whose
// blocks end below G. The skip comes in the last cycle that capture is off (in_resume clear)
// or in the cycle that it resumes.
task automatic skip_at_resume(input string what, input bit in_resume);
  longint unsigned claim_end;
  longint unsigned open_frame;

  mode.refine_enable = 1'b0;
  next_frame(residue_for(1'b0, 1));
  claim_end  = block_end(frame);
  open_frame = frame - 64'd5_000;
  commit_ptr = FrameIdxWidth'(claim_end - 32);
  send_event(DetPreamble, 1'b1, TimeWidth'({open_frame, 8'h00}));
  wait_cycles(100);
  send_packet(1'b0, frame);
  if (block_end(open_frame) > claim_end + 3)
    fail($sformatf("%s: the open packet's blocks reach G", what));
  set_capture(1'b0);
  wait_cycles(int'($urandom_range(5, 50)));
  @(posedge clk);
  capture_off        <= !in_resume;
  capture_skip       <= 1'b1;
  capture_next_index <= FrameIdxWidth'(claim_end + 3);
  @(posedge clk);
  capture_off  <= 1'b0;
  capture_skip <= 1'b0;
  if (in_resume) begin
    expect_kept({what, ", queued job"}, 200);
    expect_start_at({what, ", queued job"}, claim_end);
    expect_status({what, ", queued job"}, StatusOk, int'(mode.nblk), 20_000);
  end else begin
    expect_status({what, ", queued job"}, StatusCaptureGap, 0, MarkBound);
  end
  wait_cycles(50);
  send_event(DetPostamble, 1'b1, TimeWidth'({open_frame + longint'(mode.l_nom), 8'h00}));
  expect_status({what, ", open packet"}, StatusCaptureGap, 0, 2000);
  expect_idle(what);
  commit_ptr = 48'h7fff_ffff_ffff;
  wait_cycles(20);
endtask

initial
  if (running) begin
    longint unsigned claim_end;
    longint unsigned post_frame;
    int unsigned     aborts_before;
    int unsigned     accepted_before;

    start_test();
    u_watchdog.set_limit(1_000_000);
    set_stub_delays(2, 12);
    mode.refine_win        = 12'd288;
    mode.post_len          = 13'd512;
    mode.rs_taps           = 7'(2 * $urandom_range(20, 4) + 1);
    u_refine.ready_percent = 100;

    // SKIPPED PASS AFTER A STOP
    // A pass whose span would read below frame 0 is skipped, so after a stop only the first
    // block read counts. The span would start at frame 0.
    mode.refine_enable     = 1'b1;
    capture_gap(64'd100);
    wait_cycles(20);
    accepted_before = u_refine.accepted;
    send_packet(1'b0, longint'(mode.refine_win));
    expect_status("span below frame 0 after a gap", StatusOk, int'(mode.nblk), 20_000);
    if (u_refine.accepted != accepted_before)
      fail("span below frame 0 after a gap: pass requested");
    expect_idle("span below frame 0 after a gap");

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

    // RUNNING PASS AT A CAPTURE GAP
    // The pass reads ahead, so a gap whose G lies below its claim end stops it.
    pass_gap("running pass, gap one below the claim end", -1, 1'b1);
    pass_gap("running pass, gap at the claim end", 0, 1'b0);

    // PACKET OPENED AFTER A STOP
    // Frames up to G + StopReach - 1 can still hold samples from before the stop.
    opened_after_stop("opened after a gap, first block read below the reach", 1'b0, 1'b1, -1, 1'b1);
    opened_after_stop("opened after a gap, first block read at the reach", 1'b0, 1'b1, 0, 1'b0);
    opened_after_stop("opened after a skip, span read below the reach", 1'b1, 1'b0, -1, 1'b1);
    opened_after_stop("opened after a skip, span read at the reach", 1'b1, 1'b0, 0, 1'b0);

    // A packet opened after a stop whose reads all lie below G is decoded.
    opened_below_stop("opened after a gap, claim end at G", 0, 1'b0);
    opened_below_stop("opened after a gap, claim end one above G", 1, 1'b1);

    // A gap in the cycle of the open counts as before it, one a cycle later finds it open.
    opened_at_gap("opened in the cycle of a gap, span read at the reach", 0, 0, 1'b0);
    opened_at_gap("opened in the cycle of a gap, span read below the reach", 0, -1, 1'b1);
    opened_at_gap("opened one cycle before a gap, span read at the reach", 1, 0, 1'b1);

    // STOP AT THE PUSH
    gap_at_push("gap in the push cycle, G one below the claim end", 1'b0, -1, 1'b1);
    gap_at_push("gap in the push cycle, G at the claim end", 1'b0, 0, 1'b0);
    gap_at_push("gap in the cycle before the push, G one below the claim end", 1'b1, -1, 1'b1);

    // HELD HEAD
    // Only the head is judged on the held burst. A job behind it is judged when it becomes the
    // head, and a resume before then leaves it alone.
    held_behind_head("second job, resume before it reaches the head", 1'b1);
    held_behind_head("second job, at the head while capture is off", 1'b0);

    // CAPTURE GAP WHILE CAPTURE IS OFF
    // The ring writer holds the burst of G as after a skip.
    gap_while_off("gap while off, held burst one below the claim end", 1, 2, 1'b1);
    gap_while_off("gap while off, held burst at the claim end", 0, 3, 1'b0);

    // SKIP AT THE RESUME
    skip_at_resume("skip in the last cycle off", 1'b0);
    skip_at_resume("skip in the resume cycle", 1'b1);

    // the next job with the pass is clean
    mode.refine_enable = 1'b1;
    next_frame(0);
    send_packet(1'b0, frame);
    expect_status("clean job", StatusOk, int'(mode.nblk), 20_000);
    expect_idle("clean job");

    if (u_refine.accepted != u_refine.answered) fail("a taken request was never answered");
    finish_test();
  end
