// Ring claims widened for the refinement pass: burst-aligned start, postamble span in the end.
bit running = selected("seq_refine_claims");

// A new claim needs its reach division before the pointer takes it.
localparam int ClaimLatency = 50;

// Claim start written from the claim rule of the specification: the preamble frame less the
// filter margin and the reach R, and with the pass also less half the prototype and W_r + 4
// lags, rounded down to a burst. R takes W_r + 4 lags at the largest 1 + a and the sweep
// correction at the end of the window's scale range where it reaches back, rounded up.
function automatic longint claim_start_model(input longint unsigned frame, input eu_mode_t m);
  longint half_taps;
  longint sweep;
  longint spread;
  longint scale_high;
  longint scale_sweep;
  longint lags;
  longint reach_num;
  longint reach_den;
  longint back;
  half_taps = (longint'(m.rs_taps) + 1) / 2;
  sweep = m.sweep_delay;
  if (sweep < 0) sweep = -sweep;
  spread = longint'(m.l_nom) * 10486 / (longint'(1) << 20) + 1;
  scale_high = spread + longint'(m.post_margin) + longint'(m.det_hold) + 8;
  scale_sweep = (m.sweep_delay < 0) ? spread + longint'(m.post_margin) + 4 : scale_high;
  lags = m.refine_enable ? longint'(m.refine_win) + 4 : 0;
  reach_num = 256 * lags * scale_high + sweep * scale_sweep;
  reach_den = 256 * longint'(m.l_nom);
  back = half_taps + 4 + (reach_num + reach_den - 1) / reach_den;
  if (m.refine_enable) begin
    back += half_taps + lags;
    return ((longint'(frame) - back) / 8) * 8;
  end
  return longint'(frame) - back;
endfunction

task automatic expect_protect(input longint value, input string what);
  wait_cycles(10);
  if (!protect_valid) fail($sformatf("%s: no protection", what));
  else if (longint'(protect_ptr) != value)
    fail($sformatf("%s: protection pointer %0d, expected %0d", what, protect_ptr, value));
endtask

// A job with the pass starts once the commit passes its postamble frame and the filter
// margin. The postamble span beyond is read while the writer commits it.
task automatic expect_start_at(input longint data_end, input string what);
  commit_ptr = FrameIdxWidth'(data_end - 1);
  for (int i = 0; i < 400; i++) begin
    @(posedge clk);
    if (job_active) begin
      fail($sformatf("%s: job started with the commit one frame short of its data end", what));
      break;
    end
  end
  commit_ptr = FrameIdxWidth'(data_end);
  wait_cycles(5);
  if (!job_active) fail($sformatf("%s: job did not start with the commit at its data end", what));
endtask

int unsigned no_peak_pulses = 0;
eu_job_t     cpl_job;

always @(posedge clk) begin
  if (running && rst_n && refine_no_peak) no_peak_pulses <= no_peak_pulses + 1;
  if (running && cpl_valid && cpl_ready) cpl_job <= job;
end

// A refined pair moved by shift frames, whose recomputed blocks end excess frames past the
// coarse claim end. Past it the coarse values stay, as after a pass with no peak.
task automatic refined_past_end(input longint unsigned frame, input longint excess);
  longint      coarse_end;
  longint      refined_end;
  longint      shift;
  longint      block_reach;
  int unsigned no_peak_before;
  string       what;

  what = $sformatf("refined claim end %0d past the coarse one", excess);
  mode.sweep_delay = 32'sd0;
  mode.refine_enable = 1'b1;
  mode.refine_win = 12'd500;
  mode.post_len = 13'd512;
  block_reach = longint'(mode.d0) - (longint'(mode.lpc) << mode.osr_log2)
              + (longint'(mode.nblk) * ((longint'(1) << mode.n_log2) + longint'(mode.lg)) - 1)
              * (longint'(1) << mode.osr_log2) + longint'(mode.rs_taps) / 2 + 1;
  coarse_end = longint'(frame) + longint'(mode.l_nom) + longint'(mode.post_len)
             + longint'(mode.refine_win) - 1 + longint'(mode.rs_taps) / 2 + 1;
  shift = coarse_end + excess - block_reach - longint'(frame);
  refined_end = longint'(frame) + shift + block_reach;
  u_refine.plan_status.push_back(RefineOk);
  u_refine.plan_t_pre.push_back(TimeWidth'({frame + 64'(shift), 8'h00}));
  u_refine.plan_t_post.push_back(TimeWidth'({frame + 64'(shift) + 64'(mode.l_nom), 8'h00}));
  no_peak_before = no_peak_pulses;
  send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
  wait_cycles(3);
  send_event(DetPostamble, 1'b0, TimeWidth'({frame + 64'(mode.l_nom), 8'h00}));
  wait_completions(cpl_done_count + 1, 50_000);
  if (cpl_log[$].status != StatusOk || cpl_log[$].blocks != mode.nblk)
    fail($sformatf("%s: status %s, %0d blocks", what, cpl_log[$].status.name(), cpl_log[$].blocks));
  if (excess > 0) begin
    if (longint'(cpl_log[$].t_pre) != longint'(frame) * 256)
      fail($sformatf("%s: t_pre %0h, expected the coarse one", what, cpl_log[$].t_pre));
    if (longint'(cpl_job.claim_end) != coarse_end)
      fail($sformatf("%s: claim end %0d, expected %0d", what, cpl_job.claim_end, coarse_end));
    if (no_peak_pulses != no_peak_before + 1) fail($sformatf("%s: no no-peak report", what));
  end else begin
    if (longint'(cpl_log[$].t_pre) != (longint'(frame) + shift) * 256)
      fail($sformatf("%s: t_pre %0h, expected the refined one", what, cpl_log[$].t_pre));
    if (longint'(cpl_job.claim_end) != refined_end)
      fail($sformatf("%s: claim end %0d, expected %0d", what, cpl_job.claim_end, refined_end));
    if (no_peak_pulses != no_peak_before) fail($sformatf("%s: no-peak reported", what));
  end
endtask

initial
  if (running) begin
    longint unsigned frame_a;
    longint unsigned frame_b;
    longint unsigned frame_c;
    eu_mode_t mode_a;
    eu_mode_t mode_b;
    eu_mode_t mode_c;
    longint start_a;
    longint start_b;
    longint start_c;
    longint end_a;
    longint end_b;
    longint data_a;
    longint data_b;
    longint margin;

    start_test();
    u_watchdog.set_limit(40_000);
    set_stub_delays(20, 60);
    commit_ptr = '0;
    frame_a = 64'd5_000_000 + 64'($urandom_range(0, 7));
    frame_b = frame_a + 64'd9_000 + 64'($urandom_range(0, 7));
    frame_c = frame_b + 64'd40_000;

    // The sweep-bias room alone moves the claim by about 120 frames.
    mode_a = default_mode();
    mode_a.rs_taps = 7'(2 * $urandom_range(30, 4) + $urandom_range(1, 0));
    mode_a.sweep_delay = -32'sd3_000_000;
    mode_a.refine_enable = 1'b1;
    mode_a.refine_win = 12'($urandom_range(1024, 200));
    mode_a.post_len = 13'd512;

    mode_b = mode_a;
    mode_b.sweep_delay = 32'sd0;
    mode_b.refine_win = 12'd500;

    mode_c = mode_a;
    mode_c.refine_enable = 1'b0;

    // OPEN PACKETS HOLD THE WIDENED CLAIM
    mode = mode_a;
    start_a = claim_start_model(frame_a, mode_a);
    send_event(DetPreamble, 1'b0, TimeWidth'({frame_a, 8'h00}));
    wait_cycles(ClaimLatency);
    expect_protect(start_a, "first packet open");
    if (start_a % 8 != 0) fail("model claim not burst aligned");
    mode = mode_b;
    start_b = claim_start_model(frame_b, mode_b);
    send_event(DetPreamble, 1'b1, TimeWidth'({frame_b, 8'h00}));
    wait_cycles(ClaimLatency);
    expect_protect(start_a, "second packet open");

    // QUEUED JOBS KEEP IT
    // A has M = 256 L_nom, so its corrected postamble time is exact. B has M = 1.005 of that.
    mode = mode_a;
    send_event(DetPostamble, 1'b0, TimeWidth'({frame_a + 64'(mode_a.l_nom), 8'h00}));
    wait_cycles(400);
    send_event(DetPostamble, 1'b1,
               TimeWidth'(64'({frame_b, 8'h00}) + 64'(mode_b.l_nom) * 64'd257_280 / 64'd1000));
    wait_cycles(400);
    expect_protect(start_a, "both queued");

    // The claim end is one past the frame that the filter reads floor(T/2) frames above the
    // last postamble span output, post_len + W_r - 1 outputs after t_post at step 1 + a.
    margin = (longint'(mode_a.rs_taps) + 1) / 2 + 4;
    end_a = longint'(frame_a) + longint'(mode_a.l_nom) + longint'(mode_a.post_len)
          + longint'(mode_a.refine_win) - 1 + longint'(mode_a.rs_taps) / 2 + 1;
    data_a = longint'(frame_a) + longint'(mode_a.l_nom) + margin + 1;
    expect_start_at(data_a, "first job");
    if (longint'(job.claim_start) != start_a)
      fail($sformatf("first job claim start %0d, expected %0d", job.claim_start, start_a));
    if (longint'(job.claim_end) != end_a)
      fail($sformatf("first job claim end %0d, expected %0d", job.claim_end, end_a));

    wait_completions(1, 50_000);
    expect_protect(start_b, "first job complete, second queued");

    // 1,011 outputs at 1.005 reach 1,016.055 frames past the postamble.
    margin = (longint'(mode_b.rs_taps) + 1) / 2 + 4;
    end_b  = longint'(frame_b) + longint'(mode_b.l_nom) * 1005 / 1000 + 1016
           + longint'(mode_b.rs_taps) / 2 + 1;
    data_b = longint'(frame_b) + longint'(mode_b.l_nom) * 257_280 / 1000 / 256 + margin + 1;
    expect_start_at(data_b, "second job");
    if (longint'(job.claim_end) != end_b)
      fail($sformatf("second job claim end %0d, expected %0d", job.claim_end, end_b));
    wait_completions(2, 50_000);
    wait_cycles(10);
    if (protect_valid || claims_held) fail("claim held after both completions");

    // WITHOUT THE PASS THE CLAIM IS NOT WIDENED
    commit_ptr = 48'h7fff_ffff_ffff;
    mode = mode_c;
    start_c = claim_start_model(frame_c, mode_c);
    send_event(DetPreamble, 1'b0, TimeWidth'({frame_c, 8'h00}));
    wait_cycles(ClaimLatency);
    expect_protect(start_c, "packet without the pass");
    send_event(DetPostamble, 1'b0, TimeWidth'({frame_c + 64'(mode_c.l_nom), 8'h00}));
    wait_completions(3, 50_000);

    if (cpl_log.size() != 3) fail("completions missing");
    foreach (cpl_log[i]) begin
      if (cpl_log[i].status != StatusOk) fail($sformatf("completion %0d status", i));
    end
    if (u_refine.accepted != 2) fail($sformatf("%0d pass requests, expected 2", u_refine.accepted));

    // REFINED CLAIM END PAST THE COARSE ONE
    mode = mode_b;
    refined_past_end(frame_c + 64'd40_000, 1);
    refined_past_end(frame_c + 64'd80_000, 0);
    if (u_refine.accepted != 4) fail($sformatf("%0d pass requests, expected 4", u_refine.accepted));
    finish_test();
  end
