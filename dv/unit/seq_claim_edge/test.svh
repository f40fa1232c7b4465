// Claims at the worst scale of the postamble window, with W_r at its commit minimum.
bit running = selected("seq_claim_edge");

// A new claim needs its reach division before the pointer takes it.
localparam int ClaimLatency = 50;

// L_nom is a power of two, so the scale and the sweep correction of a peak at either edge of
// the window are exact in the design's formats and the expected frames are exact too.
localparam longint LNom = 4096;
localparam longint PostMargin = 80;
localparam longint DetHold = 128;
localparam longint PostLen = 512;
localparam longint SweepRaw = 6_758_400;  // 26,400 samples per unit scale, raw 24.8

// The claim record of slot 0 is written 33 cycles after the preamble event, and it is held
// from the cycle after.
localparam longint ClaimWrite = 33;

longint preamble_cycle = -1;
logic   claim_seen = 1'b0;

always @(posedge clk)
  if (running) begin
    if (det_evt.valid && det_evt.kind == DetPreamble) preamble_cycle <= longint'(cycle);
    claim_seen <= u_dut.slot_claim_valid[0];
    if (rst_n && u_dut.slot_claim_valid[0] && !claim_seen
      && longint'(cycle) - preamble_cycle != ClaimWrite + 1)
      fail($sformatf(
           "claim held %0d cycles after the preamble, expected %0d",
           longint'(cycle) - preamble_cycle,
           ClaimWrite + 1
           ));
  end

longint window;
longint taps;
longint half_taps;
longint spread;
longint scale_high;
longint scale_low;

// SPECIFICATION TERMS
function automatic longint floor_div(input longint num, input longint den);
  longint q;
  q = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) q = q - 1;
  return q;
endfunction

// Claim start of the rule: floor(t_pre) less the filter margin, half the prototype, V = W_r + 4
// and R = ceil((256 V E_hi + s E_s) / (256 L_nom)), rounded down to a burst.
function automatic longint claim_model(input longint t_pre, input longint sweep_raw);
  longint lags;
  longint scale_sweep;
  longint magnitude;
  longint reach;
  longint back;
  lags = window + 4;
  magnitude = (sweep_raw < 0) ? -sweep_raw : sweep_raw;
  scale_sweep = (sweep_raw < 0) ? scale_low : scale_high;
  reach = floor_div(256 * lags * scale_high + magnitude * scale_sweep + 256 * LNom - 1, 256 * LNom);
  back = (half_taps + 4) + half_taps + lags + reach;
  return 8 * floor_div(floor_div(t_pre, 256) - back, 8);
endfunction

// A claim sized for scales up to 1/64: W_r / 64 and 1/64 of sweep_delay.
function automatic longint narrow_claim_model(input longint t_pre, input longint sweep_raw);
  longint magnitude;
  longint back;
  magnitude = (sweep_raw < 0) ? -sweep_raw : sweep_raw;
  back = 2 * half_taps + 4 + magnitude / 16384 + window + window / 64;
  return 8 * floor_div(floor_div(t_pre, 256) - back, 8);
endfunction

// Positions in units of 2^-20 frames: t in 1/256 and the ratio in 1/4,096.
function automatic longint corrected(input longint t, input longint interval,
                                     input longint sweep_raw);
  return t - sweep_raw * (interval - 256 * LNom) / (256 * LNom);
endfunction

// First frame the filter reads for the output at lag -lags of the preamble span.
function automatic longint lag_read(input longint t_pre_c, input longint interval,
                                    input longint lags);
  return floor_div(t_pre_c * 4096 - lags * (interval / 256) * 256, 1 << 20) - (taps - 1) / 2;
endfunction

task automatic expect_protect(input longint value, input string what);
  wait_cycles(10);
  if (!protect_valid) fail($sformatf("%s: no protection", what));
  else if (longint'(protect_ptr) != value)
    fail($sformatf("%s: protection pointer %0d, expected %0d", what, protect_ptr, value));
endtask

// One packet with its postamble at the given offset from L_nom, in samples.
task automatic run_packet(input longint unsigned frame, input longint excess,
                          input longint sweep_raw, input bit worst, input string what);
  longint t_pre;
  longint t_post;
  longint interval;
  longint t_pre_c;
  longint t_post_c;
  longint claim;
  longint first_read;
  longint lag_first;
  longint far_end;
  longint block_end;
  longint claim_end;
  longint data_end;
  longint offset;
  longint block_len;
  longint osr;
  longint margin;
  int unsigned done_before;

  mode.sweep_delay = 32'(sweep_raw);
  t_pre = longint'(frame) * 256 + longint'($urandom_range(255, 0));
  interval = 256 * (LNom + excess);
  t_post = t_pre + interval;
  t_pre_c = corrected(t_pre, interval, sweep_raw);
  t_post_c = corrected(t_post, interval, sweep_raw);
  margin = half_taps + 4;

  // OPEN PACKET
  claim = claim_model(t_pre, sweep_raw);
  commit_ptr = '0;
  desc_avail = 1'b0;
  send_event(DetPreamble, 1'b0, TimeWidth'(t_pre));
  wait_cycles(ClaimLatency);
  expect_protect(claim, {what, ": open claim"});

  // The claim holds the lowest frame that the span and fine timing can read at this scale.
  // At the worst scale of the sweep's sign, a claim sized for 1/64 does not hold it.
  first_read = lag_read(t_pre_c, interval, window);
  lag_first  = lag_read(t_pre_c, interval, window + 4);
  if (claim > lag_first)
    fail($sformatf("%s: claim %0d above the fine-timing read %0d", what, claim, lag_first));
  if (worst && narrow_claim_model(t_pre, sweep_raw) <= first_read)
    fail($sformatf("%s: the case does not reach below a claim sized for 1/64", what));
  $display("%s: claim %0d, span read %0d, fine-timing read %0d, claim at 1/64 %0d", what, claim,
           first_read, lag_first, narrow_claim_model(t_pre, sweep_raw));

  // QUEUED JOB
  send_event(DetPostamble, 1'b0, TimeWidth'(t_post));
  wait_cycles(400);
  expect_protect(claim, {what, ": queued claim"});
  if (longint'(job.ratio) != (interval / 256) << 20)
    fail($sformatf("%s: ratio %h", what, job.ratio));
  if (longint'(job.t_pre) != t_pre_c)
    fail($sformatf("%s: t_pre %0d, expected %0d", what, job.t_pre, t_pre_c));
  if (longint'(job.claim_start) != claim)
    fail($sformatf("%s: record claim start %0d, expected %0d", what, job.claim_start, claim));

  // The far end is one past the last frame read for the last postamble span output,
  // post_len + W_r - 1 outputs after t_post at the job's own scale, unless the blocks read
  // further. The filter reads floor(T/2) frames above an output.
  osr = longint'(1) << mode.osr_log2;
  offset = longint'(mode.d0) - osr * longint'(mode.lpc);
  block_len = (longint'(1) << mode.n_log2) + longint'(mode.lg);
  far_end = floor_div(t_post_c * 4096 + (PostLen + window - 1) * (interval / 256) * 256, 1 << 20) +
      taps / 2 + 1;
  block_end = floor_div(
      t_pre_c * 4096
      + (offset + (longint'(mode.nblk) * block_len - 1) * osr) * (interval / 256) * 256,
      1 << 20
  ) + taps / 2 + 1;
  claim_end = (far_end > block_end) ? far_end : block_end;
  if (longint'(job.claim_end) != claim_end)
    fail($sformatf("%s: claim end %0d, expected %0d", what, job.claim_end, claim_end));

  // START ON THE COMMITTED POINTER
  // The job starts once the commit passes its postamble frame and the margin, and the
  // resampler waits for the rest of the postamble span.
  data_end   = floor_div(t_post_c, 256) + margin + 1;
  desc_avail = 1'b1;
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
  done_before = cpl_done_count;
  wait_completions(done_before + 1, 60_000);
  if (cpl_log[$].status != StatusOk) fail($sformatf("%s: status %s", what, cpl_log[$].status));
  wait_cycles(10);
  if (protect_valid) fail($sformatf("%s: claim held after the completion", what));
endtask

initial
  if (running) begin
    longint unsigned frame;

    start_test();
    u_watchdog.set_limit(20_000);
    set_stub_delays(10, 40);

    mode.l_nom = 24'(LNom);
    mode.post_margin = 16'(PostMargin);
    mode.det_hold = 12'(DetHold);
    mode.post_len = 13'(PostLen);
    mode.refine_enable = 1'b1;
    mode.rs_taps = 7'($urandom_range(64, 2));
    mode.refine_win = 12'((longint'(mode.lg) << mode.osr_log2) + 32);
    window = longint'(mode.refine_win);
    taps = longint'(mode.rs_taps);
    half_taps = (taps + 1) / 2;
    spread = LNom * 10486 / (longint'(1) << 20) + 1;
    scale_high = spread + PostMargin + DetHold + 8;
    scale_low = spread + PostMargin + 4;
    $display("W_r %0d, taps %0d, d %0d, E_hi %0d, E_lo %0d", window, taps, spread, scale_high,
             scale_low);

    frame = 64'd5_000_000 + 64'($urandom_range(4095, 0));

    // Positive sweep_delay reaches furthest back at the largest scale, the window's far edge.
    run_packet(frame, scale_high, SweepRaw, 1'b1, "positive sweep, far edge");
    frame += 64'd20_000;
    // Negative sweep_delay reaches furthest back at the most negative scale, the near edge.
    run_packet(frame, -scale_low, -SweepRaw, 1'b1, "negative sweep, near edge");
    frame += 64'd20_000;
    run_packet(frame, scale_high, -SweepRaw, 1'b0, "negative sweep, far edge");
    frame += 64'd20_000;
    run_packet(frame, -scale_low, SweepRaw, 1'b0, "positive sweep, near edge");

    if (cpl_log.size() != 4) fail($sformatf("%0d completions, expected 4", cpl_log.size()));
    if (u_refine.accepted != 4) fail($sformatf("%0d pass requests, expected 4", u_refine.accepted));
    finish_test();
  end
