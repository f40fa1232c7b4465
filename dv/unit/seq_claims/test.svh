// Ring claims: oldest claim protected, block-by-block advance, release, start on the committed pointer.
bit running = selected("seq_claims");

// A new claim needs its reach division before the pointer takes it.
localparam int ClaimLatency = 50;

longint unsigned frame_a = 64'd3_000_000;
longint unsigned frame_b = 64'd3_010_000;
longint margin;
longint ahead;  // frames the filter reads above its last output
longint block_len;
longint osr;

// Input frame of the first sample of block b, exactly as the model computes it.
function automatic longint window_frame(input longint unsigned frame, input real ratio,
                                        input int b);
  real position;
  position = real'(frame) + (real'(mode.d0) - real'(osr * mode.lpc)) * ratio
             + real'(b) * real'(block_len) * real'(osr) * ratio;
  return longint'($floor(position));
endfunction

function automatic longint claim_end_model(input longint unsigned frame, input real ratio);
  real position;
  position = real'(frame) + (real'(mode.d0) - real'(osr * mode.lpc)) * ratio
             + real'(longint'(mode.nblk) * block_len - 1) * real'(osr) * ratio;
  return longint'($floor(position)) + ahead + 1;
endfunction

task automatic expect_protect(input longint value, input string what);
  wait_cycles(10);
  if (!protect_valid) fail($sformatf("%s: no protection", what));
  else if (longint'(protect_ptr) != value) begin
    fail($sformatf("%s: protection pointer %0d, expected %0d", what, protect_ptr, value));
  end
endtask

task automatic expect_no_start(input int cycles, input string what);
  for (int i = 0; i < cycles; i++) begin
    @(posedge clk);
    if (job_active || desc_take) begin
      fail($sformatf("%s: job started early", what));
      break;
    end
  end
endtask

task automatic follow_blocks(input longint unsigned frame, input real ratio, input longint other);
  longint expected_claim;
  longint candidate;
  expected_claim = longint'(frame) - margin;
  for (int b = 0; b < int'(mode.nblk); b++) begin
    int n;
    n = 0;
    while (!done_valid[0] && n < 20_000) begin
      @(posedge clk);
      n++;
    end
    @(posedge clk);
    candidate = window_frame(frame, ratio, b + 1) - margin;
    if (candidate > expected_claim) expected_claim = candidate;
    expect_protect((other >= 0 && other < expected_claim) ? other : expected_claim, $sformatf(
                   "after block %0d", b));
  end
endtask

initial
  if (running) begin
    real ratio_b;
    longint end_a;
    longint end_b;

    start_test();
    u_watchdog.set_limit(15_000);
    mode.nblk    = 16'd6;
    mode.rs_taps = 7'(2 * $urandom_range(30, 4) + $urandom_range(1, 0));
    margin       = (longint'(mode.rs_taps) + 1) / 2 + 4;
    ahead        = longint'(mode.rs_taps) / 2;
    block_len    = (longint'(1) << mode.n_log2) + longint'(mode.lg);
    osr          = longint'(1) << mode.osr_log2;
    ratio_b      = 1.005;
    set_stub_delays(60, 120);

    // TWO OPEN PACKETS, OLDEST PROTECTED
    desc_avail = 1'b1;
    commit_ptr = '0;
    send_event(DetPreamble, 1'b0, TimeWidth'({frame_a, 8'h00}));
    wait_cycles(ClaimLatency);
    expect_protect(longint'(frame_a) - margin, "first packet open");
    send_event(DetPreamble, 1'b1, TimeWidth'({frame_b, 8'h00}));
    wait_cycles(ClaimLatency);
    expect_protect(longint'(frame_a) - margin, "second packet open");
    send_event(DetPostamble, 1'b0, TimeWidth'({frame_a + 64'(mode.l_nom), 8'h00}));
    wait_cycles(300);
    // M is 256 L_nom times 1.005 exactly
    send_event(DetPostamble, 1'b1,
               TimeWidth'(64'({frame_b, 8'h00}) + 64'(mode.l_nom) * 64'd257_280 / 64'd1000));
    wait_cycles(300);
    expect_protect(longint'(frame_a) - margin, "both queued");

    // START WAITS FOR THE COMMITTED POINTER
    end_a = claim_end_model(frame_a, 1.0);
    commit_ptr = FrameIdxWidth'(end_a - 1);
    expect_no_start(400, "commit one frame short of the claim end");
    commit_ptr = FrameIdxWidth'(end_a);
    wait_cycles(5);
    if (!job_active) fail("job did not start with the commit at the claim end");
    else if (longint'(job.claim_end) != end_a)
      fail($sformatf("claim end %0d, expected %0d", job.claim_end, end_a));

    // CLAIM FOLLOWS THE RESAMPLER
    follow_blocks(frame_a, 1.0, longint'(frame_b) - margin);
    wait_completions(1, 50_000);
    expect_protect(longint'(frame_b) - margin, "first job complete");

    // SECOND JOB, SCALED
    end_b = claim_end_model(frame_b, ratio_b);
    commit_ptr = FrameIdxWidth'(end_b - 2);
    expect_no_start(400, "commit short of the second claim");
    commit_ptr = FrameIdxWidth'(end_b + 2);
    wait_cycles(5);
    if (!job_active) fail("second job did not start");
    follow_blocks(frame_b, ratio_b, -1);
    wait_completions(2, 50_000);
    wait_cycles(10);
    if (protect_valid || claims_held) fail("claim held after the last completion");
    if (cpl_log.size() != 2 || cpl_log[0].status != StatusOk || cpl_log[1].status != StatusOk) begin
      fail("completions");
    end
    finish_test();
  end
