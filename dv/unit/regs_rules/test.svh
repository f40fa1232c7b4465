// Every range rule at and beyond its limit, the ring-change refusal, and a random sweep.
bit running = selected("regs_rules");

tb_mode_t active_model;
int result;
int rule;
int refusals[int];

// Commits m and checks the outcome against the expected rule and against the model.
task automatic run_case(input string what, input tb_mode_t m, input int want_rule);
  int model_rule;
  model_rule = expected_rule(m, active_model, capture_en || claims_held);
  expect_eq({what, " (model)"}, model_rule, want_rule);
  write_mode(m);
  commit(result, rule);
  if (result == EuCommitPending) begin
    read_commit_status(result, rule);
  end
  expect_eq({what, " rule"}, rule, want_rule);
  expect_eq({what, " result"}, result, (want_rule == 0) ? EuCommitApplied : EuCommitRefused);
  if (want_rule == 0) begin
    active_model = m;
  end else begin
    refusals[want_rule] = 1;
  end
endtask

// CASE SERVER
// Every case runs in this one process and the callers wait for it. Verilator inlines a task at
// each call site, and the 75 calls of the commit sequence made the build several minutes long.
string case_what;
tb_mode_t case_mode;
int case_rule;
bit case_posted = 1'b0;

initial
  if (running) begin
    forever begin
      wait (case_posted);
      run_case(case_what, case_mode, case_rule);
      case_posted = 1'b0;
    end
  end

task automatic try_mode(input string what, input tb_mode_t m, input int want_rule);
  case_what   = what;
  case_mode   = m;
  case_rule   = want_rule;
  case_posted = 1'b1;
  wait (!case_posted);
endtask

task automatic random_field(inout tb_mode_t m);
  case ($urandom_range(
      0, 27
  ))
    0: m.cic_ratio = $urandom_range(0, 70);
    1: m.osr_log2 = $urandom_range(0, 3);
    2: m.nco_word = {$urandom_range(0, 1), 31'($urandom)};
    3: m.n_log2 = $urandom_range(6, 14);
    4: m.lg = $urandom_range(0, 600);
    5: m.lpc = $urandom_range(0, 200);
    6: m.pilot_count = $urandom_range(0, 8191);
    7: m.pilot_count = $urandom_range(28, 300);
    8: m.pilot_dp_log2 = $urandom_range(0, 13);
    9: m.pilot_k0 = int'($urandom_range(0, 1300)) - 650;
    10: m.s_max = $urandom_range(0, 40);
    11: m.omp_o_log2 = $urandom_range(0, 3);
    12: m.pre_len = $urandom_range(60, 4100);
    13: m.post_len = $urandom_range(60, 4100);
    14: m.nblk = $urandom_range(0, 6);
    15: m.l_nom = $urandom_range(10000, 800000);
    16: m.d0 = $urandom_range(0, 4000);
    17: m.ring_log2 = $urandom_range(5, 22);
    18: m.ring_base = longint'($urandom_range(0, 255)) << $urandom_range(8, 30);
    19: m.cfo_count = $urandom_range(0, 40);
    20: m.cfo_step = $urandom_range(100, 140);
    21: m.cfo_refine = $urandom_range(0, 15);
    22: m.rs_taps = $urandom_range(0, 70);
    23: m.det_mask = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 255);
    24: m.refine_enable = $urandom_range(0, 1);
    25: begin
      m.refine_enable = 1;
      m.refine_win = m.lg * (1 << m.osr_log2) + 32 + $urandom_range(0, 2) - 1;
      if ($urandom_range(0, 3) == 0) m.refine_win = $urandom_range(900, 1100);
      m.refine_win = m.refine_win % 4096;
    end
    26:
    m.post_margin = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 65535) :
        m.l_nom / 4 - m.l_nom / 100 - m.det_hold - $urandom_range(0, 20);
    default: begin
      m.det_theta = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 65535);
      m.det_hold  = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 4095);
    end
  endcase
endtask

tb_mode_t m;
tb_mode_t base;
int model_rule;

initial
  if (running) begin
    read_seed();
    reset_dut();
    active_model = legal_mode();
    base = legal_mode();

    // DECIMATION AND OSR
    m = base;
    m.cic_ratio = 0;
    try_mode("R = 0", m, RuleDecimation);
    m = base;
    m.cic_ratio = 65;
    try_mode("R = 65", m, RuleDecimation);
    m = base;
    m.osr_log2 = 0;
    try_mode("OSR 1", m, RuleOsr);
    m = base;
    m.osr_log2 = 3;
    try_mode("OSR 8", m, RuleOsr);

    // CARRIER, R 1 AND OSR 2 SO B/fs = 1/4
    m = base;
    m.nco_word = 542293850;
    try_mode("carrier low edge", m, RuleCarrier);
    m = base;
    m.nco_word = 542293851;
    try_mode("carrier low edge + 1", m, RuleNone);
    m = base;
    m.nco_word = 1382043932;
    try_mode("carrier high edge", m, RuleCarrier);
    m = base;
    m.nco_word = 1382043931;
    try_mode("carrier high edge - 1", m, RuleNone);
    m = base;
    m.nco_word = 0;
    try_mode("carrier at DC", m, RuleCarrier);

    // SUBCARRIERS AND GUARD
    m = base;
    m.n_log2 = 6;
    try_mode("N = 64", m, RuleSubcarriers);
    m = base;
    m.n_log2 = 14;
    try_mode("N = 16,384", m, RuleSubcarriers);
    m = base;
    m.lpc = m.lg;
    try_mode("Lpc = Lg", m, RuleGuard);

    // PILOTS, N 1,024 AND Dp 4
    m = base;
    m.pilot_count = 4096;
    try_mode("P = 4,096", m, RulePilots);
    m = base;
    m.pilot_count = 31;
    try_mode("P = 31", m, RulePilots);
    m = base;
    m.pilot_count = 32;
    m.s_max = 8;
    try_mode("P = 32", m, RuleNone);
    m = base;
    m.pilot_count = 257;
    m.pilot_k0 = -512;
    try_mode("P > N/Dp", m, RulePilots);
    m = base;
    m.pilot_count = 256;
    m.pilot_k0 = -512;
    try_mode("P = N/Dp", m, RuleNone);
    m = base;
    m.pilot_k0 = -513;
    try_mode("comb start below -N/2", m, RulePilots);
    m = base;
    m.pilot_k0 = 512 - 127 * 4;
    try_mode("comb end at N/2", m, RulePilots);
    m = base;
    m.pilot_k0 = 511 - 127 * 4;
    try_mode("comb end at N/2 - 1", m, RuleNone);
    m = base;
    m.pilot_dp_log2 = 0;
    try_mode("Dp = 1", m, RulePilots);
    m = base;
    m.pilot_dp_log2 = 13;
    try_mode("Dp = 8,192", m, RulePilots);
    m = base;
    m.n_log2 = 13;
    m.pilot_dp_log2 = 1;
    m.pilot_count = 2049;
    m.pilot_k0 = 0;
    m.lg = 1000;
    m.nblk = 1;
    m.l_nom = 40000;
    try_mode("P = 2,049 at N 8,192", m, RulePilots);
    m.pilot_count = 2048;
    try_mode("P = 2,048 at N 8,192", m, RuleNone);

    // SPARSITY
    m = base;
    m.s_max = 0;
    try_mode("S = 0", m, RuleSparsity);
    m = base;
    m.s_max = 33;
    m.pilot_count = 200;
    m.pilot_k0 = -400;
    try_mode("S = 33", m, RuleSparsity);
    m = base;
    m.s_max = 32;
    try_mode("S = P/4 = 32", m, RuleNone);
    m = base;
    m.pilot_count = 64;
    m.s_max = 17;
    try_mode("S > P/4", m, RuleSparsity);

    // DICTIONARY
    m = base;
    m.lg = 256;
    try_mode("Lg = N/Dp", m, RuleDictionary);
    m = base;
    m.lg = 255;
    try_mode("Lg = N/Dp - 1", m, RuleNone);
    m = base;
    m.pilot_dp_log2 = 1;
    m.omp_o_log2 = 2;
    try_mode("O = 4 > Dp = 2", m, RuleDictionary);
    m = base;
    m.pilot_dp_log2 = 1;
    m.omp_o_log2 = 1;
    try_mode("O = Dp = 2", m, RuleNone);
    m = base;
    m.omp_o_log2 = 3;
    m.pilot_dp_log2 = 4;
    m.pilot_count = 32;
    m.s_max = 8;
    try_mode("O = 8", m, RuleDictionary);

    // REFERENCES
    m = base;
    m.pre_len = 63;
    try_mode("preamble 63", m, RuleReference);
    m = base;
    m.pre_len = 4097;
    try_mode("preamble 4,097", m, RuleReference);
    m = base;
    m.post_len = 63;
    try_mode("postamble 63", m, RuleReference);
    m = base;
    m.post_len = 4097;
    try_mode("postamble 4,097", m, RuleReference);
    m = base;
    m.pre_len = 64;
    m.post_len = 4096;
    try_mode("references 64 and 4,096", m, RuleNone);

    // PACKET
    m = base;
    m.nblk = 0;
    try_mode("Nblk = 0", m, RulePacket);
    m = base;
    m.l_nom = 11263;
    try_mode("blocks past L_nom", m, RulePacket);
    m = base;
    m.l_nom = 11264;
    try_mode("blocks end at L_nom", m, RuleNone);
    m = base;
    m.l_nom = 766977;
    try_mode("packet over 4 s", m, RulePacket);
    m = base;
    m.l_nom = 766976;
    try_mode("packet of 4 s", m, RuleNone);

    // RING
    m = base;
    m.ring_log2 = 6;
    try_mode("ring 2^6", m, RuleRing);
    m = base;
    m.ring_log2 = 21;
    try_mode("ring 2^21", m, RuleRing);
    m = base;
    m.ring_base = 64'h10_0000;
    try_mode("ring base misaligned", m, RuleRing);
    m = base;
    m.ring_base = 64'h20_0000;
    try_mode("ring base aligned", m, RuleNone);
    base = m;

    // RING CHANGE WHILE BUSY
    set_ctrl(1'b1, 1'b0);
    m = base;
    m.ring_base = 64'h40_0000;
    try_mode("ring moved with capture on", m, RuleRingBusy);
    m = base;
    m.ring_log2 = 15;
    try_mode("ring resized with capture on", m, RuleRingBusy);
    m = base;
    m.lg = 200;
    try_mode("ring kept with capture on", m, RuleNone);
    base = m;
    set_ctrl(1'b0, 1'b0);
    claims_held = 1'b1;
    m = base;
    m.ring_base = 64'h40_0000;
    try_mode("ring moved with a claim held", m, RuleRingBusy);
    claims_held = 1'b0;
    m = base;
    m.ring_base = 64'h40_0000;
    try_mode("ring moved when idle", m, RuleNone);
    base = m;

    // Accepted while idle, then a claim appears before the boundary: dropped at apply.
    set_ctrl(1'b0, 1'b1);
    m = base;
    m.ring_base = 64'h80_0000;
    write_mode(m);
    commit(result, rule);
    expect_eq("ring move accepted while idle", result, EuCommitPending);
    claims_held = 1'b1;
    @(negedge clk);
    boundary = 1'b1;
    @(negedge clk);
    boundary = 1'b0;
    claims_held = 1'b0;
    read_commit_status(result, rule);
    expect_eq("ring move dropped at apply", result, EuCommitRefused);
    expect_eq("ring move dropped rule", rule, RuleRingBusy);
    expect_active("active set kept after drop", base);
    set_ctrl(1'b0, 1'b0);

    // CFO GRID, RESAMPLER, DETECTOR
    m = base;
    m.cfo_count = 0;
    try_mode("CFO count 0", m, RuleCfoGrid);
    m = base;
    m.cfo_count = 33;
    try_mode("CFO count 33", m, RuleCfoGrid);
    m = base;
    m.cfo_step = 129;
    try_mode("CFO step 129", m, RuleCfoGrid);
    m = base;
    m.cfo_refine = 13;
    try_mode("CFO refine 13", m, RuleCfoGrid);
    m = base;
    m.cfo_count = 32;
    m.cfo_step = 128;
    m.cfo_refine = 12;
    try_mode("CFO limits", m, RuleNone);
    m = base;
    m.rs_taps = 0;
    try_mode("taps 0", m, RuleResampler);
    m = base;
    m.rs_taps = 65;
    try_mode("taps 65", m, RuleResampler);
    m = base;
    m.rs_taps = 64;
    try_mode("taps 64", m, RuleNone);
    m = base;
    m.det_mask = 0;
    try_mode("no detection channel", m, RuleDetector);
    m = base;
    m.det_theta = 0;
    try_mode("zero threshold", m, RuleDetector);
    m = base;
    m.det_hold = 0;
    try_mode("zero hold", m, RuleDetector);

    // REFINEMENT WINDOW, OSR 2 AND Lg 128
    m = base;
    m.lg = 128;
    m.refine_enable = 1;
    m.refine_win = 287;
    try_mode("W_r below OSR Lg + 32", m, RuleRefine);
    m.refine_win = 288;
    try_mode("W_r at OSR Lg + 32", m, RuleNone);
    m.refine_win = 1025;
    try_mode("W_r above the maximum", m, RuleRefine);
    m.refine_enable = 0;
    try_mode("W_r ignored while disabled", m, RuleNone);
    base = m;

    // POSTAMBLE WINDOW, L_nom 12,288 AND det_hold 64
    // d = floor(12,288 * 10,486 / 2^20) + 1 = 123, so E_hi = 195 + post_margin reaches
    // L_nom / 4 = 3,072 at a margin of 2,877.
    m = base;
    m.post_margin = 2877;
    try_mode("window scale at 1/4", m, RuleNone);
    m.post_margin = 2878;
    try_mode("window scale one sample past 1/4", m, RuleWindow);
    m.post_margin = 2877;
    m.det_hold = 65;
    try_mode("hold window one sample past 1/4", m, RuleWindow);
    m.det_hold = 64;
    m.l_nom = 12287;
    try_mode("L_nom one below the window's bound", m, RuleWindow);
    m = base;
    m.post_margin = 2878;
    m.refine_enable = 1;
    m.refine_win = 288;
    try_mode("window rule with the pass", m, RuleWindow);

    // LOWEST RULE WINS
    m = base;
    m.rs_taps = 0;
    m.lpc = m.lg;
    m.osr_log2 = 0;
    try_mode("three rules", m, RuleOsr);

    for (int rule_code = 1; rule_code < 18; rule_code++) begin
      expect_eq($sformatf("rule %0d refused at least once", rule_code), refusals.exists(rule_code),
                1);
    end

    // RANDOM SWEEP AGAINST THE MODEL
    base = active_model;
    for (int trial = 0; trial < 150; trial++) begin
      m = base;
      repeat ($urandom_range(1, 3)) random_field(m);
      if ($urandom_range(0, 7) == 0) begin
        set_ctrl(1'b1, 1'b0);
      end else begin
        set_ctrl(1'b0, 1'b0);
      end
      claims_held = ($urandom_range(0, 7) == 0);
      model_rule  = expected_rule(m, active_model, capture_en || claims_held);
      try_mode($sformatf("random trial %0d", trial), m, model_rule);
      claims_held = 1'b0;
    end

    finish();
  end
