// Commit rule of the refinement window at its limits, its read-back and the no-peak counter.
bit running = selected("regs_refine");

tb_mode_t active_model;
int result;
int rule;

task automatic try_mode(input string what, input tb_mode_t m, input int want_rule);
  expect_eq({what, " (model)"}, expected_rule(m, active_model, 1'b0), want_rule);
  write_mode(m);
  commit(result, rule);
  if (result == EuCommitPending) begin
    read_commit_status(result, rule);
  end
  expect_eq({what, " rule"}, rule, want_rule);
  expect_eq({what, " result"}, result, (want_rule == 0) ? EuCommitApplied : EuCommitRefused);
  if (want_rule == 0) begin
    active_model = m;
  end
  expect_active({what, " active set"}, active_model);
endtask

task automatic expect_refine_words(input string what, input tb_mode_t shadow,
                                   input tb_mode_t active);
  logic [31:0] data;
  read_ok(EuRegRefine, data);
  expect_eq({what, " shadow ENABLE"}, data[EuRefineEnableLsb+:EuRefineEnableWidth],
            shadow.refine_enable);
  expect_eq({what, " shadow WIN"}, data[EuRefineWinLsb+:EuRefineWinWidth], shadow.refine_win);
  read_ok(EuRegRefine + EuActiveDelta, data);
  expect_eq({what, " active ENABLE"}, data[EuRefineEnableLsb+:EuRefineEnableWidth],
            active.refine_enable);
  expect_eq({what, " active WIN"}, data[EuRefineWinLsb+:EuRefineWinWidth], active.refine_win);
endtask

task automatic pulse_no_peak(input int count);
  for (int i = 0; i < count; i++) begin
    @(negedge clk);
    refine_no_peak = 1'b1;
    @(negedge clk);
    refine_no_peak = 1'b0;
    repeat ($urandom_range(0, 3)) @(negedge clk);
  end
endtask

tb_mode_t base;
tb_mode_t m;
logic [31:0] data;
int pulses;
logic err_flag;

initial
  if (running) begin
    read_seed();
    reset_dut();
    active_model = legal_mode();
    base = legal_mode();

    // RESET VALUES
    read_expect("REFINE reset", EuRegRefine, 32'd64 << EuRefineWinLsb);
    expect_refine_words("after reset", base, base);
    expect_eq("refine_enable after reset", mode.refine_enable, 0);
    expect_eq("refine_win after reset", mode.refine_win, 64);

    // LOWER LIMIT AT OSR 2, Lg 128
    m = base;
    m.refine_enable = 1;
    m.refine_win = 2 * 128 + 32;
    try_mode("W_r = OSR Lg + 32 at OSR 2", m, RuleNone);
    expect_refine_words("lower limit applied", m, m);
    m.refine_win = 2 * 128 + 31;
    try_mode("W_r = OSR Lg + 31 at OSR 2", m, RuleRefine);
    expect_refine_words("lower limit - 1 refused", m, active_model);
    m.refine_win = 2 * 128 + 32;
    m.lg = 129;
    try_mode("Lg raised under a fixed W_r", m, RuleRefine);

    // LOWER LIMIT AT OSR 4
    m = base;
    m.osr_log2 = 2;
    m.l_nom = 24576;
    m.refine_enable = 1;
    m.refine_win = 4 * 128 + 32;
    try_mode("W_r = OSR Lg + 32 at OSR 4", m, RuleNone);
    m.refine_win = 4 * 128 + 31;
    try_mode("W_r = OSR Lg + 31 at OSR 4", m, RuleRefine);

    // UPPER LIMIT
    m = base;
    m.lg = 16;
    m.lpc = 4;
    m.refine_enable = 1;
    m.refine_win = 1024;
    try_mode("W_r = 1,024", m, RuleNone);
    m.refine_win = 1025;
    try_mode("W_r = 1,025", m, RuleRefine);
    m.refine_win = 4095;
    try_mode("W_r = 4,095", m, RuleRefine);

    // DISABLED PASS IGNORES THE WINDOW
    m.refine_enable = 0;
    try_mode("W_r = 4,095 disabled", m, RuleNone);
    m.refine_win = 0;
    try_mode("W_r = 0 disabled", m, RuleNone);
    expect_refine_words("disabled", m, m);

    // CLAIM INSIDE A RING OF 2^14 FRAMES
    // The claim needs S (L_nom + E_hi) / L_nom frames, S = L_nom + post_len + 2 W_r + 8, and 2
    // taps and 32 more. With post_margin 16 and det_hold 32, E_hi = d + 56 = 201, and the claim
    // needs 16,383.36 frames at L_nom 14,456 and 16,384.36 at 14,457.
    m = base;
    m.ring_log2 = 14;
    m.post_margin = 16;
    m.det_hold = 32;
    m.l_nom = 14456;
    m.refine_enable = 1;
    m.refine_win = 288;
    try_mode("refinement claim fills the ring", m, RuleNone);
    m.l_nom = 14457;
    try_mode("refinement claim one frame over the ring", m, RuleRefine);
    // The sweep correction adds |sweep_delay| (E_hi + E_lo) / (256 L_nom) with E_lo = 165. At
    // L_nom 14,416, 40.58 frames are left, which 409,180 fills and 409,181 exceeds.
    m.l_nom = 14416;
    m.sweep_delay = -409181;
    try_mode("sweep-bias room pushes the claim over", m, RuleRefine);
    m.sweep_delay = 409180;
    try_mode("sweep-bias room fills the ring", m, RuleNone);
    m.sweep_delay = 409181;
    try_mode("positive sweep-bias room pushes the claim over", m, RuleRefine);
    m.refine_enable = 0;
    m.l_nom = 14457;
    try_mode("same packet without the pass", m, RuleNone);

    // A wider window. With post_margin 256 and det_hold 64, E_hi = d + 328 = 470 at L_nom
    // 14,156, the claim needs 16,383.39 frames there and 16,384.38 at 14,157. At 14,116 the
    // sweep room ends between 167,675 and 167,676.
    m = base;
    m.ring_log2 = 14;
    m.l_nom = 14156;
    m.refine_enable = 1;
    m.refine_win = 288;
    try_mode("claim at the wider window's scale fills the ring", m, RuleNone);
    m.l_nom = 14157;
    try_mode("claim at the wider window's scale one frame over", m, RuleRefine);
    m.l_nom = 14116;
    m.sweep_delay = -167675;
    try_mode("wider window with sweep room fills the ring", m, RuleNone);
    m.sweep_delay = -167676;
    try_mode("wider window with sweep room over the ring", m, RuleRefine);

    // NO-PEAK COUNTER
    read_expect("no-peak count after reset", EuRegRefineNoPeak, 0);
    pulses = $urandom_range(3, 12);
    pulse_no_peak(pulses);
    read_expect("no-peak count", EuRegRefineNoPeak, pulses);
    apb_write(EuRegRefineNoPeak, 32'hFFFF_FFFF, err_flag);
    expect_eq("no-peak count is read-only", err_flag, 1);
    read_expect("no-peak count after a write", EuRegRefineNoPeak, pulses);
    reset_dut();
    read_expect("no-peak count after a reset", EuRegRefineNoPeak, 0);

    finish();
  end
