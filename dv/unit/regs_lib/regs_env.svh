// Shared testbench body of the eu_regs unit tests, included inside module tb.

import eu_pkg::*;

`include "eu_reg_map.svh"

// CLOCK, RESET AND DUT
logic clk = 1'b0;
logic rst_n = 1'b1;  // falls after time 0 so the asynchronous reset sees an edge
always #5 clk = ~clk;

eu_apb_req_t        apb_req = '0;
eu_apb_rsp_t        apb_rsp;
eu_mode_t           mode;
logic               capture_en;
logic               det_en;
logic               boundary = 1'b0;
logic               claims_held = 1'b0;
bank_use_t          bank_use = '0;
eu_tbl_wr_t         tbl_wr;
eu_map_req_t        map_req_a = '0;
eu_map_rsp_t        map_rsp_a;
eu_map_req_t        map_req_b = '0;
eu_map_rsp_t        map_rsp_b;
addr_t              desc_base;
logic        [15:0] desc_count;
logic        [15:0] desc_tail;
logic        [15:0] desc_head = '0;
logic               desc_clear;
logic               abort;
eu_health_t         health = '0;
logic        [31:0] capture_gaps = '0;
frame_idx_t         commit_ptr = '0;
logic               job_active = 1'b0;
eu_job_t            job = '0;
logic               refine_no_peak = 1'b0;
logic               ring_drop = 1'b0;
logic        [ 1:0] packet_drop = 2'd0;  // packets lost in the cycle
irq_vec_t           irq_events = '0;
logic               irq;

eu_regs u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .apb_req_i       (apb_req),
    .apb_rsp_o       (apb_rsp),
    .mode_o          (mode),
    .capture_en_o    (capture_en),
    .det_en_o        (det_en),
    .boundary_i      (boundary),
    .claims_held_i   (claims_held),
    .bank_use_i      (bank_use),
    .tbl_wr_o        (tbl_wr),
    .map_req_a_i     (map_req_a),
    .map_rsp_a_o     (map_rsp_a),
    .map_req_b_i     (map_req_b),
    .map_rsp_b_o     (map_rsp_b),
    .desc_base_o     (desc_base),
    .desc_count_o    (desc_count),
    .desc_tail_o     (desc_tail),
    .desc_head_i     (desc_head),
    .desc_clear_o    (desc_clear),
    .abort_o         (abort),
    .health_i        (health),
    .capture_gaps_i  (capture_gaps),
    .commit_ptr_i    (commit_ptr),
    .job_active_i    (job_active),
    .job_i           (job),
    .refine_no_peak_i(refine_no_peak),
    .ring_drop_i     (ring_drop),
    .packet_drop_i   (packet_drop),
    .irq_events_i    (irq_events),
    .irq_o           (irq)
);

// TEST SELECTION
// Every test of the bench is compiled in, and only the one named by +test=NAME runs.
function automatic bit selected(input string name);
  string chosen;
  return $value$plusargs("test=%s", chosen) && chosen == name;
endfunction

// CHECK BOOKKEEPING
int errors = 0;
int checks = 0;
int unsigned seed = 1;
longint cycle = 0;

always @(posedge clk) cycle <= cycle + 1;

eu_tb_watchdog #(.DefaultLimit(2_000_000)) u_watchdog (.clk_i(clk));

task automatic expect_eq(input string what, input longint got, input longint want);
  checks++;
  if (got !== want) begin
    errors++;
    $display("MISMATCH at cycle %0d: %s: got 0x%0h, expected 0x%0h", cycle, what, got, want);
  end
endtask

task automatic finish();
  if (errors == 0 && checks > 0) begin
    $display("%0d checks held", checks);
    $display("TEST PASSED");
  end else begin
    $display("%0d of %0d checks failed", errors, checks);
    $display("TEST FAILED");
  end
  $finish;
endtask

task automatic read_seed();
  if (!$value$plusargs("seed=%d", seed)) begin
    seed = 1;
  end
  void'($urandom(seed));
endtask

task automatic reset_dut(input int cycles = 4);
  #1 rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  #1 rst_n = 1'b1;
endtask

// APB HOST
// Signals change at the falling edge and are sampled just before the rising edge.
int last_access_cycles;

task automatic apb_xfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, output logic [31:0] rdata, output logic err);
  int waits;
  waits = 0;
  @(negedge clk);
  apb_req.psel    = 1'b1;
  apb_req.penable = 1'b0;
  apb_req.pwrite  = write;
  apb_req.paddr   = addr;
  apb_req.pwdata  = write ? wdata : 32'hDEAD_BEEF;
  apb_req.pstrb   = write ? strb : 4'h0;
  apb_req.pprot   = 3'b000;
  @(negedge clk);
  apb_req.penable = 1'b1;
  forever begin
    #4;
    if (apb_rsp.pready) begin
      rdata = apb_rsp.prdata;
      err   = apb_rsp.pslverr;
      break;
    end
    waits++;
    if (waits > 8) begin
      $fatal(1, "APB access to 0x%03h never completed", addr);
    end
    @(negedge clk);
  end
  last_access_cycles = waits + 1;
  @(negedge clk);
  apb_req.psel    = 1'b0;
  apb_req.penable = 1'b0;
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output logic err,
                         input logic [3:0] strb = 4'hF);
  logic [31:0] unused_rdata;
  apb_xfer(1'b1, addr, data, strb, unused_rdata, err);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic err);
  apb_xfer(1'b0, addr, 32'h0, 4'h0, data, err);
endtask

task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
  logic err;
  apb_write(addr, data, err);
  expect_eq($sformatf("PSLVERR of write to 0x%03h", addr), err, 0);
endtask

task automatic read_ok(input logic [11:0] addr, output logic [31:0] data);
  logic err;
  apb_read(addr, data, err);
  expect_eq($sformatf("PSLVERR of read of 0x%03h", addr), err, 0);
endtask

task automatic read_expect(input string what, input logic [11:0] addr, input logic [31:0] want);
  logic [31:0] data;
  read_ok(addr, data);
  expect_eq(what, data, want);
endtask

// TESTBENCH VIEW OF THE MODE
// Kept as plain integers so the rule model below does its own arithmetic.
typedef struct {
  longint nco_word;
  int cic_ratio;
  int cic_shift;
  int fir_bank;
  int clip_level;
  int clip_limit;
  longint dead_floor;
  int health_log2;
  int det_mask;
  int pre_len;
  int post_len;
  int pre_bank;
  int post_bank;
  int det_theta;
  int det_hold;
  int l_nom;
  int post_margin;
  longint sweep_delay;
  int osr_log2;
  int n_log2;
  int cp_mode;
  int map_bank;
  int lg;
  int lpc;
  int d0;
  int nblk;
  int pilot_k0;
  int pilot_dp_log2;
  int pilot_count;
  int s_max;
  int omp_o_log2;
  int omp_eta;
  int cfo_start;
  int cfo_step;
  int cfo_count;
  int cfo_refine;
  int rs_taps;
  int rs_bank;
  int modulation;
  int cir_enable;
  int stats_enable;
  int snap_enable;
  int hydro_mask;
  int llr_gain;
  longint job_watchdog;
  longint ring_base;
  int ring_log2;
  int refine_enable;
  int refine_win;
} tb_mode_t;

// Legal mode: N 1,024, Dp 4, P 128, OSR 2, R 1, fc = fs/4.
function automatic tb_mode_t legal_mode();
  tb_mode_t m;
  m.nco_word = 64'h4000_0000;
  m.cic_ratio = 1;
  m.cic_shift = 0;
  m.fir_bank = 0;
  m.clip_level = 'h7F0000;
  m.clip_limit = 16;
  m.dead_floor = 256;
  m.health_log2 = 12;
  m.det_mask = 'hFF;
  m.pre_len = 1024;
  m.post_len = 1024;
  m.pre_bank = 0;
  m.post_bank = 0;
  m.det_theta = 'h2000;
  m.det_hold = 64;
  m.l_nom = 12288;
  m.post_margin = 256;
  m.sweep_delay = 0;
  m.osr_log2 = 1;
  m.n_log2 = 10;
  m.cp_mode = 0;
  m.map_bank = 0;
  m.lg = 128;
  m.lpc = 32;
  m.d0 = 2048;
  m.nblk = 4;
  m.pilot_k0 = -256;
  m.pilot_dp_log2 = 2;
  m.pilot_count = 128;
  m.s_max = 16;
  m.omp_o_log2 = 1;
  m.omp_eta = 'h100;
  m.cfo_start = 'hFE00;
  m.cfo_step = 128;
  m.cfo_count = 9;
  m.cfo_refine = 8;
  m.rs_taps = 32;
  m.rs_bank = 0;
  m.modulation = 1;
  m.cir_enable = 0;
  m.stats_enable = 0;
  m.snap_enable = 0;
  m.hydro_mask = 'hFF;
  m.llr_gain = 'h100;
  m.job_watchdog = 0;
  m.ring_base = 0;
  m.ring_log2 = 16;
  m.refine_enable = 0;
  m.refine_win = 64;
  return m;
endfunction

function automatic logic [31:0] put(input logic [31:0] word, input int unsigned lsb,
                                    input int unsigned width, input longint value);
  logic [31:0] mask;
  mask = (width >= 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 32'd1);
  return (word & ~(mask << lsb)) | ((32'(value) & mask) << lsb);
endfunction

typedef struct {
  logic [11:0] offset;
  logic [31:0] data;
} reg_word_t;

// Register image of a mode, built from the generated field positions.
function automatic void mode_words(input tb_mode_t m, output reg_word_t words[$]);
  logic [31:0] w;
  words = {};
  words.push_back('{EuRegNcoWord, put(0, EuNcoWordWordLsb, EuNcoWordWordWidth, m.nco_word)});
  w = put(0, EuCicRatioLsb, EuCicRatioWidth, m.cic_ratio);
  w = put(w, EuCicShiftLsb, EuCicShiftWidth, m.cic_shift);
  w = put(w, EuCicFirBankLsb, EuCicFirBankWidth, m.fir_bank);
  w = put(w, EuCicHealthLog2Lsb, EuCicHealthLog2Width, m.health_log2);
  words.push_back('{EuRegCic, w});
  words.push_back('{EuRegClipLevel, put(0, EuClipLevelLevelLsb, EuClipLevelLevelWidth, m.clip_level)
                  });
  words.push_back('{EuRegClipLimit, put(0, EuClipLimitLimitLsb, EuClipLimitLimitWidth, m.clip_limit)
                  });
  words.push_back('{EuRegDeadFloor, put(0, EuDeadFloorFloorLsb, EuDeadFloorFloorWidth, m.dead_floor)
                  });
  w = put(0, EuDetCtrlMaskLsb, EuDetCtrlMaskWidth, m.det_mask);
  w = put(w, EuDetCtrlPreBankLsb, EuDetCtrlPreBankWidth, m.pre_bank);
  w = put(w, EuDetCtrlPostBankLsb, EuDetCtrlPostBankWidth, m.post_bank);
  w = put(w, EuDetCtrlHoldLsb, EuDetCtrlHoldWidth, m.det_hold);
  words.push_back('{EuRegDetCtrl, w});
  w = put(0, EuRefLenPreLsb, EuRefLenPreWidth, m.pre_len);
  w = put(w, EuRefLenPostLsb, EuRefLenPostWidth, m.post_len);
  words.push_back('{EuRegRefLen, w});
  words.push_back('{EuRegDetTheta, put(0, EuDetThetaThetaLsb, EuDetThetaThetaWidth, m.det_theta)});
  words.push_back('{EuRegLNom, put(0, EuLNomLengthLsb, EuLNomLengthWidth, m.l_nom)});
  words.push_back('{EuRegPostMargin,
                  put(0, EuPostMarginMarginLsb, EuPostMarginMarginWidth, m.post_margin)});
  words.push_back('{EuRegSweepDelay,
                  put(0, EuSweepDelayDelayLsb, EuSweepDelayDelayWidth, m.sweep_delay)});
  w = put(0, EuBlockFmtOsrLog2Lsb, EuBlockFmtOsrLog2Width, m.osr_log2);
  w = put(w, EuBlockFmtNLog2Lsb, EuBlockFmtNLog2Width, m.n_log2);
  w = put(w, EuBlockFmtCpModeLsb, EuBlockFmtCpModeWidth, m.cp_mode);
  w = put(w, EuBlockFmtMapBankLsb, EuBlockFmtMapBankWidth, m.map_bank);
  words.push_back('{EuRegBlockFmt, w});
  w = put(0, EuGuardLgLsb, EuGuardLgWidth, m.lg);
  w = put(w, EuGuardLpcLsb, EuGuardLpcWidth, m.lpc);
  words.push_back('{EuRegGuard, w});
  words.push_back('{EuRegD0, put(0, EuD0OffsetLsb, EuD0OffsetWidth, m.d0)});
  words.push_back('{EuRegNblk, put(0, EuNblkCountLsb, EuNblkCountWidth, m.nblk)});
  w = put(0, EuPilotK0Lsb, EuPilotK0Width, m.pilot_k0);
  w = put(w, EuPilotDpLog2Lsb, EuPilotDpLog2Width, m.pilot_dp_log2);
  words.push_back('{EuRegPilot, w});
  words.push_back('{EuRegPilotCount,
                  put(0, EuPilotCountCountLsb, EuPilotCountCountWidth, m.pilot_count)});
  w = put(0, EuOmpSMaxLsb, EuOmpSMaxWidth, m.s_max);
  w = put(w, EuOmpOLog2Lsb, EuOmpOLog2Width, m.omp_o_log2);
  w = put(w, EuOmpEtaLsb, EuOmpEtaWidth, m.omp_eta);
  words.push_back('{EuRegOmp, w});
  w = put(0, EuCfoGridStartLsb, EuCfoGridStartWidth, m.cfo_start);
  w = put(w, EuCfoGridStepLsb, EuCfoGridStepWidth, m.cfo_step);
  words.push_back('{EuRegCfoGrid, w});
  w = put(0, EuCfoCtrlCountLsb, EuCfoCtrlCountWidth, m.cfo_count);
  w = put(w, EuCfoCtrlRefineLsb, EuCfoCtrlRefineWidth, m.cfo_refine);
  words.push_back('{EuRegCfoCtrl, w});
  w = put(0, EuResamplerTapsLsb, EuResamplerTapsWidth, m.rs_taps);
  w = put(w, EuResamplerBankLsb, EuResamplerBankWidth, m.rs_bank);
  words.push_back('{EuRegResampler, w});
  w = put(0, EuOutputModulationLsb, EuOutputModulationWidth, m.modulation);
  w = put(w, EuOutputCirEnLsb, EuOutputCirEnWidth, m.cir_enable);
  w = put(w, EuOutputStatsEnLsb, EuOutputStatsEnWidth, m.stats_enable);
  w = put(w, EuOutputSnapEnLsb, EuOutputSnapEnWidth, m.snap_enable);
  w = put(w, EuOutputHydroMaskLsb, EuOutputHydroMaskWidth, m.hydro_mask);
  w = put(w, EuOutputLlrGainLsb, EuOutputLlrGainWidth, m.llr_gain);
  words.push_back('{EuRegOutput, w});
  words.push_back('{EuRegJobWatchdog,
                  put(0, EuJobWatchdogCyclesLsb, EuJobWatchdogCyclesWidth, m.job_watchdog)});
  words.push_back('{EuRegRingBaseLo, put(0, EuRingBaseLoAddrLsb, EuRingBaseLoAddrWidth, m.ring_base)
                  });
  words.push_back('{EuRegRingBaseHi,
                  put(0, EuRingBaseHiAddrLsb, EuRingBaseHiAddrWidth, m.ring_base >> 32)});
  words.push_back('{EuRegRingSize, put(0, EuRingSizeLog2Lsb, EuRingSizeLog2Width, m.ring_log2)});
  w = put(0, EuRefineEnableLsb, EuRefineEnableWidth, m.refine_enable);
  w = put(w, EuRefineWinLsb, EuRefineWinWidth, m.refine_win);
  words.push_back('{EuRegRefine, w});
endfunction

task automatic write_mode(input tb_mode_t m);
  reg_word_t words[$];
  mode_words(m, words);
  foreach (words[i]) begin
    write_ok(words[i].offset, words[i].data);
  end
endtask

// Checks the DUT's active set on mode_o against the testbench mode.
task automatic expect_active(input string what, input tb_mode_t m);
  expect_eq({what, " nco_word"}, mode.nco_word, m.nco_word);
  expect_eq({what, " cic_ratio"}, mode.cic_ratio, m.cic_ratio);
  expect_eq({what, " pre_len"}, mode.pre_len, m.pre_len);
  expect_eq({what, " post_len"}, mode.post_len, m.post_len);
  expect_eq({what, " n_log2"}, mode.n_log2, m.n_log2);
  expect_eq({what, " lg"}, mode.lg, m.lg);
  expect_eq({what, " lpc"}, mode.lpc, m.lpc);
  expect_eq({what, " pilot_count"}, mode.pilot_count, m.pilot_count % 4096);
  expect_eq({what, " pilot_k0"}, mode.pilot_k0, m.pilot_k0);
  expect_eq({what, " s_max"}, mode.s_max, m.s_max);
  expect_eq({what, " cfo_start"}, $unsigned(mode.cfo_start), m.cfo_start);
  expect_eq({what, " llr_gain"}, mode.llr_gain, m.llr_gain);
  expect_eq({what, " map_bank"}, mode.map_bank, m.map_bank);
  expect_eq({what, " ring_base"}, mode.ring_base, m.ring_base);
  expect_eq({what, " ring_log2"}, mode.ring_log2, m.ring_log2);
  expect_eq({what, " job_watchdog"}, mode.job_watchdog, m.job_watchdog);
  expect_eq({what, " sweep_delay"}, $unsigned(mode.sweep_delay), m.sweep_delay & 64'hFFFF_FFFF);
  expect_eq({what, " refine_enable"}, mode.refine_enable, m.refine_enable);
  expect_eq({what, " refine_win"}, mode.refine_win, m.refine_win);
endtask

// RANGE RULE MODEL
// Written from the rate and range rules, with real arithmetic for the carrier.
// Returns the lowest-numbered broken rule, or 0.
function automatic int expected_rule(input tb_mode_t m, input tb_mode_t active,
                                     input bit ring_busy);
  bit broken[int];
  int n, dp, osr, o, p;
  real fc, b;
  longint data_end, span, ring_bytes;
  longint sweep, refine_span, refine_need;
  longint spread, scale_high, scale_low;

  n   = 1 << m.n_log2;
  dp  = 1 << m.pilot_dp_log2;
  osr = 1 << m.osr_log2;
  o   = 1 << m.omp_o_log2;
  p   = m.pilot_count;

  if (m.cic_ratio < 1 || m.cic_ratio > 64) broken[1] = 1;
  if (osr != 2 && osr != 4) broken[2] = 1;
  if (m.cic_ratio >= 1) begin
    fc = real'(m.nco_word) / 4294967296.0;
    b  = 1.0 / (2.0 * m.cic_ratio * osr);
    if (!(0.99 * fc - b / 2.0 > 0.0) || !(1.01 * fc + b / 2.0 < 0.45)) broken[3] = 1;
  end else begin
    broken[3] = 1;
  end
  if (m.n_log2 < 7 || m.n_log2 > 13) broken[4] = 1;
  if (m.lpc >= m.lg) broken[5] = 1;
  if (m.pilot_dp_log2 < 1 || m.pilot_dp_log2 > 12) broken[6] = 1;
  if (p < 32 || p > 2048) broken[6] = 1;
  if (longint'(p) * dp > n) broken[6] = 1;
  if (longint'(m.pilot_k0) < -longint'(n / 2)) broken[6] = 1;
  if (longint'(m.pilot_k0) + longint'(p - 1) * dp >= longint'(n / 2)) broken[6] = 1;
  if (m.s_max < 1 || m.s_max > 32 || m.s_max > p / 4) broken[7] = 1;
  if (m.omp_o_log2 > 2 || o > dp) broken[8] = 1;
  if (longint'(m.lg) * dp >= n) broken[8] = 1;
  if (m.pre_len < 64 || m.pre_len > 4096 || m.post_len < 64 || m.post_len > 4096) broken[9] = 1;
  data_end = longint'(m.d0) + longint'(osr) * m.nblk * (n + m.lg);
  span = (longint'(m.l_nom) + m.post_len) * m.cic_ratio;
  if (m.nblk == 0 || data_end > m.l_nom || span > 768000) broken[10] = 1;
  ring_bytes = 64'd32 << m.ring_log2;
  if (m.ring_log2 < 7 || m.ring_log2 > 20 || (m.ring_base % ring_bytes) != 0) broken[11] = 1;
  if (ring_busy && (m.ring_base != active.ring_base || m.ring_log2 != active.ring_log2))
    broken[12] = 1;
  if (m.cfo_count < 1 || m.cfo_count > 32 || m.cfo_step > 128 || m.cfo_refine > 12) broken[13] = 1;
  if (m.rs_taps < 1 || m.rs_taps > 64) broken[14] = 1;
  if (m.det_mask == 0 || m.det_theta == 0 || m.det_hold == 0) broken[15] = 1;
  // The postamble window's largest excess E_hi over L_nom and its largest shortfall E_lo.
  spread = longint'(m.l_nom) * 10486 / (64'd1 << 20) + 1;
  scale_high = spread + m.post_margin + m.det_hold + 8;
  scale_low = spread + m.post_margin + 4;
  // The refinement window covers OSR Lg plus a coarse error of 32 samples, and the claim of a
  // packet widened by the window and four lags on both sides fits the ring at the largest
  // scale, with the sweep correction at both ends of the scale range. Both sides are compared
  // as multiples of 1 / (256 L_nom).
  if (m.refine_enable) begin
    if (m.refine_win > 1024 || m.refine_win < m.lg * osr + 32) broken[16] = 1;
    sweep = m.sweep_delay & 64'hFFFF_FFFF;
    if (sweep >= 64'h8000_0000) sweep = 64'h1_0000_0000 - sweep;
    refine_span = longint'(m.l_nom) + m.post_len + 2 * m.refine_win + 8;
    refine_need = 256 * refine_span * (longint'(m.l_nom) + scale_high)
                + sweep * (scale_high + scale_low) + 256 * (2 * m.rs_taps + 32) * longint'(m.l_nom);
    if (refine_need > 256 * (longint'(m.l_nom) << m.ring_log2)) broken[16] = 1;
  end
  if (4 * scale_high > longint'(m.l_nom)) broken[17] = 1;

  for (int rule = 1; rule < 18; rule++) begin
    if (broken.exists(rule)) return rule;
  end
  return 0;
endfunction

// COMMIT HELPERS
task automatic read_commit_status(output int result, output int rule);
  logic [31:0] data;
  read_ok(EuRegCommitStatus, data);
  result = (data >> EuCommitStatusResultLsb) & ((1 << EuCommitStatusResultWidth) - 1);
  rule   = (data >> EuCommitStatusRuleLsb) & ((1 << EuCommitStatusRuleWidth) - 1);
endtask

// Writes COMMIT and waits until the checker has decided.
task automatic commit(output int result, output int rule);
  write_ok(EuRegCommit, 32'h1 << EuCommitGoLsb);
  for (int i = 0; i < 20; i++) begin
    read_commit_status(result, rule);
    if (result != EuCommitBusy) return;
  end
  $fatal(1, "commit never left BUSY");
endtask

task automatic set_ctrl(input bit capture, input bit detect);
  write_ok(EuRegCtrl, (32'(capture) << EuCtrlCaptureEnLsb) | (32'(detect) << EuCtrlDetEnLsb));
endtask
