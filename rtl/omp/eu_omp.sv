// OMP channel estimator over the comb pilots of a block, two channels in flight.
module eu_omp #(
    parameter eu_pkg::eu_cfg_t Cfg       = eu_pkg::EuCfgDefault,
    parameter type             mem_req_t = eu_pkg::eu_mem_req_t,
    parameter type             mem_rsp_t = eu_pkg::eu_mem_rsp_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  eu_pkg::eu_job_t       job_i,
    input  logic                  abort_i,
    input  logic                  cmd_valid_i,
    output logic                  cmd_ready_o,
    input  eu_pkg::eu_blk_cmd_t   cmd_i,
    output logic                  done_valid_o,
    output eu_pkg::eu_blk_done_t  done_o,
    output eu_pkg::eu_fft_req_t   fft_req_o,
    input  eu_pkg::eu_fft_rsp_t   fft_rsp_i,
    output eu_pkg::eu_cir_entry_t cir_o,
    input  logic                  cir_ready_i,
    output mem_req_t              rd_req_o,
    input  mem_rsp_t              rd_rsp_i,
    output mem_req_t              wr_req_o,
    input  mem_rsp_t              wr_rsp_i
);

  import eu_pkg::*;
  import eu_omp_pkg::*;

  localparam int unsigned Paths = Cfg.MaxPaths;
  localparam int unsigned PathWidth = $clog2(Paths);
  localparam int unsigned WordWidth = Lanes * 2 * CoefWidth;
  localparam int unsigned Words = (1 << Cfg.MaxPilotsLog2) / Lanes;
  localparam int unsigned WordAddrWidth = $clog2(Words);

  typedef logic [AtomWidth-1:0] atom_t;
  typedef logic [PathWidth:0] count_t;

  typedef enum logic [1:0] {
    BlkIdle,
    BlkRun,
    BlkFinish
  } blk_state_e;

  // Steps of one channel in a context
  typedef enum logic [3:0] {
    CtxIdle,
    CtxLoad,
    CtxPrep,
    CtxFft,
    CtxColumn,
    CtxQr,
    CtxScale,
    CtxResid,
    CtxCir,
    CtxSynth,
    CtxInfo
  } ctx_state_e;

  // COMMAND AND MODE
  blk_state_e              blk_state_q;
  eu_blk_cmd_t             cmd_q;
  logic        [NumCh-1:0] ch_left_q;
  logic                    abort_q;
  eu_mode_t                mode;

  assign mode = job_i.mode;

  logic  [11:0] pilots;
  logic  [ 8:0] pilot_words;  // ceil(P / 8)
  logic  [ 3:0] fft_log2;
  logic  [ 3:0] phase_log2;
  atom_t        atom_limit;

  assign pilots      = mode.pilot_count;
  assign pilot_words = 9'((13'(pilots) + 13'd7) >> 3);
  assign phase_log2  = 4'(mode.omp_o_log2) + mode.n_log2;
  assign fft_log2    = phase_log2 - mode.pilot_dp_log2;
  assign atom_limit  = atom_t'(mode.lg) << mode.omp_o_log2;

  // CHANNEL ORDER
  logic       ch_any;
  logic [2:0] ch_next;
  always_comb begin
    ch_any  = 1'b0;
    ch_next = '0;
    for (int c = NumCh - 1; c >= 0; c--) begin
      if (ch_left_q[c]) begin
        ch_any  = 1'b1;
        ch_next = 3'(c);
      end
    end
  end

  // CONTEXT STATE
  ctx_state_e                  state_q      [Contexts];
  logic         [         2:0] ch_q         [Contexts];
  logic                        started_q    [Contexts];  // resource granted
  logic                        cir_done_q   [Contexts];
  atom_t        [   Paths-1:0] atom_list_q  [Contexts];
  cplx_coef_t   [   Paths-1:0] gain_fix_q   [Contexts];
  count_t                      chosen_q     [Contexts];
  atom_t                       new_atom_q   [Contexts];
  eu_info_cfo_t                cfo_info_q   [Contexts];
  logic         [SumWidth-2:0] energy_int_q [Contexts];
  eu_float_t                   threshold_q  [Contexts];

  // Gain scale
  logic         [         1:0] scale_step_q [Contexts];
  count_t                      scale_index_q[Contexts];
  logic signed  [         9:0] exp_max_q    [Contexts];
  logic         [        12:0] exp_sum_q    [Contexts];
  logic signed  [         9:0] gain_exp_q   [Contexts];
  logic signed  [         6:0] resid_shift_q[Contexts];

  // SHARED UNITS
  // Each unit serves one context from its start to its end. When both ask
  // in one cycle the context with the lower channel goes first.
  logic                        other_lower  [Contexts];
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      other_lower[c] = (state_q[1-c] != CtxIdle) && (ch_q[1-c] < ch_q[c]);
    end
  end

  function automatic logic pick(input logic [Contexts-1:0] request, input logic prefer_one);
    if (request == 2'b11) return prefer_one;
    return request[1];
  endfunction

  logic [Contexts-1:0] load_req;
  logic [Contexts-1:0] corr_req;
  logic [Contexts-1:0] mac_req;
  logic                load_busy_q;
  logic                corr_busy_q;
  logic                mac_busy_q;
  logic                out_busy_q;  // H writes and info beat
  logic                load_owner_q;
  logic                corr_owner_q;
  logic                mac_owner_q;
  logic                out_owner_q;
  logic                load_ctx;
  logic                corr_ctx;
  logic                mac_ctx;
  logic                load_grant;
  logic                corr_grant;
  logic                mac_grant;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      load_req[c] = (state_q[c] == CtxLoad) && !started_q[c] && !abort_q;
      corr_req[c] = (state_q[c] == CtxFft) && !started_q[c] && !abort_q;
      mac_req[c]  = !started_q[c] && !abort_q &&
                    ((state_q[c] inside {CtxColumn, CtxResid}) ||
                     (state_q[c] == CtxSynth && !out_busy_q));
    end
  end

  assign load_grant = !load_busy_q && (load_req != '0);
  assign corr_grant = !corr_busy_q && (corr_req != '0);
  assign mac_grant  = !mac_busy_q && (mac_req != '0);
  assign load_ctx   = load_busy_q ? load_owner_q : pick(load_req, other_lower[0]);
  assign corr_ctx   = corr_busy_q ? corr_owner_q : pick(corr_req, other_lower[0]);
  assign mac_ctx    = mac_busy_q ? mac_owner_q : pick(mac_req, other_lower[0]);

  // PILOT READS
  logic                             loaded;
  logic                             rd_idle;
  logic                             rd_quiet;
  logic                             rd_error;
  eu_info_cfo_t                     load_info;
  logic         [     SumWidth-2:0] load_energy;
  logic                             load_we;
  logic         [WordAddrWidth-1:0] load_addr;
  logic         [    WordWidth-1:0] load_word;

  eu_omp_load #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_load (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(load_grant),
      .abort_i(abort_q),
      .pilot_base_i(job_i.scratch_base + addr_t'(eu_off_pilot(mode, cmd_q.slot, ch_q[load_ctx]))),
      .info_addr_i(job_i.scratch_base + addr_t'(eu_off_info(
          cmd_q.slot
      )) + addr_t'({ch_q[load_ctx], 4'd0})),
      .pilots_i(pilots),
      .loaded_o(loaded),
      .idle_o(rd_idle),
      .error_clear_i(cmd_valid_i && cmd_ready_o),
      .error_o(rd_error),
      .info_o(load_info),
      .energy_o(load_energy),
      .word_we_o(load_we),
      .word_addr_o(load_addr),
      .word_o(load_word),
      .rd_req_o(rd_req_o),
      .rd_rsp_i(rd_rsp_i)
  );

  // An AR that was raised before an abort is still owed, so the port is quiet
  // only once it is taken and answered.
  assign rd_quiet = rd_idle && !rd_req_o.ar_valid;

  // CORRELATION AND ARGMAX
  logic                      stream_re;
  logic  [WordAddrWidth-1:0] stream_addr;
  logic  [    WordWidth-1:0] stream_rdata;
  logic                      argmax_done;
  atom_t                     argmax_atom;

  eu_omp_corr #(
      .Cfg(Cfg)
  ) u_corr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (corr_grant),
      .log2n_i    (fft_log2),
      .words_i    (pilot_words),
      .limit_i    (atom_limit),
      .atom_list_i(atom_list_q[corr_ctx]),
      .chosen_i   (chosen_q[corr_ctx]),
      .ram_re_o   (stream_re),
      .ram_addr_o (stream_addr),
      .ram_rdata_i(stream_rdata),
      .fft_req_o  (fft_req_o),
      .fft_rsp_i  (fft_rsp_i),
      .done_o     (argmax_done),
      .atom_o     (argmax_atom)
  );

  // MAC LANES
  ctx_state_e                  mac_step;
  pass_e                       mac_pass;
  count_t                      mac_atoms;
  logic        [          9:0] mac_groups;
  logic        [         13:0] mac_count;
  logic                        mac_done;
  logic                        sum_we;
  logic                        sum_corr;
  logic        [PathWidth-1:0] sum_idx;
  cplx_float_t                 sum_value;
  logic                        h_valid;
  cplx16_t     [    Lanes-1:0] h_group;
  logic                        h_pop;
  logic                        synth_pass;
  logic                        mac_ram_re;
  logic        [          7:0] mac_ram_raddr;
  logic        [WordWidth-1:0] mac_r_rdata;
  logic        [WordWidth-1:0] mac_y_rdata;
  logic                        mac_r_we;
  logic        [          7:0] mac_r_waddr;
  logic        [WordWidth-1:0] mac_r_wdata;

  assign mac_step = state_q[mac_ctx];
  assign synth_pass = (mac_step == CtxSynth);
  assign mac_pass   = (mac_step == CtxColumn) ? PassGram :
                      (mac_step == CtxResid) ? PassResid : PassSynth;
  assign mac_atoms  = (mac_step == CtxColumn) ? chosen_q[mac_ctx] + 1'b1 :
                      (chosen_q[mac_ctx] == '0) ? count_t'(1) : chosen_q[mac_ctx];
  assign mac_groups = synth_pass ? 10'((16'd1 << mode.n_log2) >> 3) - 1'b1
                                  : 10'(pilot_words) - 1'b1;
  assign mac_count = synth_pass ? 14'(1) << mode.n_log2 : 14'(pilots);

  // PHASOR BASES
  // Bins N/2 to N - 1 of the frequency response count from -N so that each
  // gets its signed subcarrier. Taken as f + N they would be off by a phase
  // of q / O cycles for a fractional delay q.
  logic [PhaseWidth-1:0] pilot_base;
  logic [PhaseWidth-1:0] mac_base;
  logic [PhaseWidth-1:0] mac_upper_base;
  logic [           9:0] mac_upper_group;

  assign pilot_base = {{(PhaseWidth - $bits(mode.pilot_k0)) {mode.pilot_k0[12]}}, mode.pilot_k0};
  assign mac_base = synth_pass ? '0 : pilot_base;
  assign mac_upper_base = synth_pass ? -(PhaseWidth'(1) << mode.n_log2) : pilot_base;
  assign mac_upper_group = 10'((16'd1 << mode.n_log2) >> 4);

  eu_omp_mac #(
      .Cfg(Cfg)
  ) u_mac (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (mac_grant),
      .pass_i       (mac_pass),
      .atoms_i      (mac_atoms),
      .groups_i     (mac_groups),
      .count_i      (mac_count),
      .base_i       (mac_base),
      .upper_group_i(mac_upper_group),
      .upper_base_i (mac_upper_base),
      .step_log2_i  (synth_pass ? 4'd0 : mode.pilot_dp_log2),
      .phase_log2_i (phase_log2),
      .new_atom_i   (new_atom_q[mac_ctx]),
      .atom_list_i  (atom_list_q[mac_ctx]),
      .gain_list_i  (gain_fix_q[mac_ctx]),
      .scale_i      (resid_shift_q[mac_ctx]),
      .busy_o       (),
      .done_o       (mac_done),
      .sum_we_o     (sum_we),
      .sum_corr_o   (sum_corr),
      .sum_idx_o    (sum_idx),
      .sum_o        (sum_value),
      .ram_re_o     (mac_ram_re),
      .ram_raddr_o  (mac_ram_raddr),
      .r_rdata_i    (mac_r_rdata),
      .y_rdata_i    (mac_y_rdata),
      .r_we_o       (mac_r_we),
      .r_waddr_o    (mac_r_waddr),
      .r_wdata_o    (mac_r_wdata),
      .h_valid_o    (h_valid),
      .h_o          (h_group),
      .h_pop_i      (h_pop)
  );

  // Y AND R ARRAYS
  eu_omp_arrays #(
      .Cfg(Cfg)
  ) u_arrays (
      .clk_i         (clk_i),
      .load_ctx_i    (load_ctx),
      .load_we_i     (load_we),
      .load_addr_i   (load_addr),
      .load_word_i   (load_word),
      .stream_ctx_i  (corr_ctx),
      .stream_re_i   (stream_re),
      .stream_addr_i (stream_addr),
      .stream_rdata_o(stream_rdata),
      .mac_ctx_i     (mac_ctx),
      .mac_re_i      (mac_ram_re),
      .mac_raddr_i   (mac_ram_raddr),
      .mac_we_i      (mac_r_we),
      .mac_waddr_i   (mac_r_waddr),
      .mac_wdata_i   (mac_r_wdata),
      .mac_r_rdata_o (mac_r_rdata),
      .mac_y_rdata_o (mac_y_rdata)
  );

  // STOP THRESHOLD
  // eta P sigma^2 in the units of the pilot mantissas, sigma^2 being absolute.
  logic              threshold_start_q;
  logic              threshold_ctx_q;
  logic              threshold_valid;
  logic              threshold_ctx;
  eu_float_t         threshold;
  eu_float_t         eta_pilots;
  logic signed [9:0] threshold_scale;
  logic signed [7:0] threshold_y_exp;

  assign threshold_y_exp = cfo_info_q[threshold_ctx_q].y_exp;
  assign threshold_scale = -10'sd8 - 10'(threshold_y_exp) - 10'(threshold_y_exp);
  assign eta_pilots = int_to_float(SumWidth'(28'(mode.omp_eta) * 28'(pilots)), threshold_scale);

  eu_fp_mul #(
      .tag_t(logic)
  ) u_threshold (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (threshold_start_q),
      .a_i     (eta_pilots),
      .b_i     (cfo_info_q[threshold_ctx_q].noise),
      .tag_i   (threshold_ctx_q),
      .valid_o (threshold_valid),
      .result_o(threshold),
      .tag_o   (threshold_ctx)
  );

  // QR
  logic        [Contexts-1:0]                qr_start;
  logic        [Contexts-1:0]                qr_done;
  logic        [Contexts-1:0][PathWidth-1:0] qr_atom;
  eu_float_t   [Contexts-1:0]                energy;
  logic        [Contexts-1:0][PathWidth-1:0] gain_idx;
  cplx_float_t [Contexts-1:0]                gain;
  eu_float_t                                 pilots_float;
  eu_float_t                                 energy_init;

  assign pilots_float = int_to_float(SumWidth'(pilots), '0);
  assign energy_init  = int_to_float(SumWidth'(energy_int_q[threshold_ctx]), '0);

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      qr_atom[c]  = PathWidth'(chosen_q[c]);
      gain_idx[c] = PathWidth'(scale_index_q[c]);
    end
  end

  eu_omp_qr #(
      .Cfg(Cfg)
  ) u_qr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .energy_load_i(threshold_valid),
      .energy_ctx_i (threshold_ctx),
      .energy_i     (energy_init),
      .sum_ctx_i    (mac_owner_q),
      .gram_we_i    (sum_we && !sum_corr),
      .gram_idx_i   (sum_idx),
      .gram_i       (sum_value),
      .corr_we_i    (sum_we && sum_corr),
      .corr_i       (sum_value),
      .start_i      (qr_start),
      .atom_i       (qr_atom),
      .pilots_i     (pilots_float),
      .done_o       (qr_done),
      .energy_o     (energy),
      .gain_idx_i   (gain_idx),
      .gain_o       (gain)
  );

  // GAIN SCALE
  // One exponent e for every fixed-point gain of a channel, chosen so that the
  // sum of |re| + |im| over the paths stays below 2^(15 + e). The lanes take
  // the gains with GainGuardBits more fraction bits than e, because at 17 bits
  // the residual error alone could swap two atoms a model OMP ranks 0.2% apart.
  function automatic logic [3:0] sum_log2(input logic [12:0] exp_sum);
    logic [3:0] result;
    result = '0;
    for (int b = 0; b < 13; b++) begin
      if ((13'd1 << b) < exp_sum) result = 4'(b + 1);
    end
    return result;
  endfunction

  function automatic logic signed [6:0] clamp_shift(input logic signed [9:0] shift);
    if (shift > 10'sd63) return 7'sd63;
    if (shift < -10'sd63) return -7'sd63;
    return 7'(shift);
  endfunction

  // WRITES
  logic         wr_start;
  logic         h_idle;
  logic         info_valid;
  logic         info_done;
  logic         wr_idle;
  logic         wr_error;
  addr_t        h_base;
  addr_t        info_wr_addr;
  eu_info_omp_t omp_info;
  logic         out_ctx;

  assign out_ctx = out_busy_q ? out_owner_q : mac_ctx;
  assign wr_start = mac_grant && synth_pass;
  assign h_base = job_i.scratch_base + addr_t'(eu_off_h(mode, cmd_q.slot, ch_q[out_ctx]));
  assign info_wr_addr = job_i.scratch_base + addr_t'(eu_off_info(
      cmd_q.slot
  )) + addr_t'({1'b1, ch_q[out_ctx], 4'd0});
  assign omp_info = '{
          reserved: '0,
          paths: 16'(chosen_q[out_ctx]),
          flags: '0,
          h_exp: 8'(cfo_info_q[out_ctx].y_exp + 8'(gain_exp_q[out_ctx]))
      };
  assign info_valid = out_busy_q && (state_q[out_ctx] == CtxInfo);

  cplx16_t [Lanes-1:0] h_scratch;
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      h_scratch[lane] = {h_group[lane].im, h_group[lane].re};
    end
  end

  eu_omp_wr #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort_q),
      .start_i      (wr_start),
      .h_base_i     (h_base),
      .h_valid_i    (h_valid),
      .h_i          (h_scratch),
      .h_pop_o      (h_pop),
      .h_idle_o     (h_idle),
      .info_valid_i (info_valid),
      .info_addr_i  (info_wr_addr),
      .info_i       (data_t'(omp_info)),
      .info_done_o  (info_done),
      .idle_o       (wr_idle),
      .error_clear_i(cmd_valid_i && cmd_ready_o),
      .error_o      (wr_error),
      .wr_req_o     (wr_req_o),
      .wr_rsp_i     (wr_rsp_i)
  );

  // CIR
  // Entries leave in channel order, so a context waits while the other one
  // still owes the entries of a lower channel. The entry in hold goes out
  // once the next one is known, so the last entry of the block can carry
  // its flag.
  eu_cir_entry_t cir_hold_q;
  logic          cir_send;
  logic          cir_fire;
  logic          cir_more;
  logic          cir_turn   [Contexts];
  logic          cir_ctx;

  function automatic eu_float_t scale_float(input eu_float_t value, input logic signed [7:0] shift);
    logic signed [9:0] exponent;
    eu_float_t         result;
    result = value;
    if (value.exp == '0) return value;
    exponent = 10'(value.exp) + 10'(shift);
    if (exponent <= 0) return FloatZero;
    if (exponent > 254) begin
      result.exp  = 8'd254;
      result.frac = '1;
    end else begin
      result.exp = 8'(exponent);
    end
    return result;
  endfunction

  always_comb begin
    cir_more = 1'b0;
    cir_ctx  = 1'b0;
    for (int c = 0; c < Contexts; c++) begin
      cir_turn[c] = !((state_q[1-c] != CtxIdle) && !cir_done_q[1-c] && (ch_q[1-c] < ch_q[c]));
      if (state_q[c] == CtxCir && cir_turn[c] && scale_index_q[c] < chosen_q[c] &&
          mode.cir_enable && !abort_q) begin
        cir_more = 1'b1;
        cir_ctx  = 1'(c);
      end
    end
  end

  assign cir_send = cir_hold_q.valid && (cir_more || blk_state_q == BlkFinish);
  assign cir_fire = cir_send && cir_ready_i;

  always_comb begin
    cir_o       = cir_hold_q;
    cir_o.valid = cir_send;
    cir_o.last  = (blk_state_q == BlkFinish);
  end

  // BLOCK CONTROL
  // No command is taken in the first cycle after reset.
  logic live_q;
  logic claim;
  logic claim_ctx;
  logic all_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign all_idle = (state_q[0] == CtxIdle) && (state_q[1] == CtxIdle);
  assign claim       = (blk_state_q == BlkRun) && ch_any && !abort_q &&
                       (state_q[0] == CtxIdle || state_q[1] == CtxIdle);
  assign claim_ctx = (state_q[0] != CtxIdle);
  assign cmd_ready_o = live_q && (blk_state_q == BlkIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_state_q       <= BlkIdle;
      cmd_q             <= '0;
      ch_left_q         <= '0;
      abort_q           <= 1'b0;
      load_busy_q       <= 1'b0;
      corr_busy_q       <= 1'b0;
      mac_busy_q        <= 1'b0;
      out_busy_q        <= 1'b0;
      load_owner_q      <= 1'b0;
      corr_owner_q      <= 1'b0;
      mac_owner_q       <= 1'b0;
      out_owner_q       <= 1'b0;
      threshold_start_q <= 1'b0;
      threshold_ctx_q   <= 1'b0;
      cir_hold_q        <= '0;
      done_valid_o      <= 1'b0;
      done_o            <= '0;
    end else begin
      done_valid_o      <= 1'b0;
      threshold_start_q <= 1'b0;

      // Abort is held for the command and ends at its done.
      if (abort_i && blk_state_q != BlkIdle) abort_q <= 1'b1;

      if (load_grant) begin
        load_busy_q  <= 1'b1;
        load_owner_q <= load_ctx;
      end
      if (corr_grant) begin
        corr_busy_q  <= 1'b1;
        corr_owner_q <= corr_ctx;
      end
      if (argmax_done) corr_busy_q <= 1'b0;
      if (mac_grant) begin
        mac_busy_q  <= 1'b1;
        mac_owner_q <= mac_ctx;
        if (synth_pass) begin
          out_busy_q  <= 1'b1;
          out_owner_q <= mac_ctx;
        end
      end
      if (mac_done) mac_busy_q <= 1'b0;

      // The loader is free once its words are in, or once an abort has drained it.
      if (load_busy_q && (loaded || (abort_q && rd_quiet))) load_busy_q <= 1'b0;
      if (loaded) begin
        threshold_start_q <= 1'b1;
        threshold_ctx_q   <= load_owner_q;
      end

      // The writer is free after the info beat, or once an aborted owner is idle.
      if (out_busy_q && (info_done || state_q[out_owner_q] == CtxIdle)) out_busy_q <= 1'b0;

      if (cir_more && (!cir_hold_q.valid || cir_fire)) begin
        cir_hold_q <= '{
            valid: 1'b1,
            ch: ch_q[cir_ctx],
            delay: atom_list_q[cir_ctx][scale_index_q[cir_ctx][PathWidth-1:0]],
            gain_re: scale_float(gain[cir_ctx].re, cfo_info_q[cir_ctx].y_exp),
            gain_im: scale_float(gain[cir_ctx].im, cfo_info_q[cir_ctx].y_exp),
            last: 1'b0
        };
      end

      if (claim) ch_left_q[ch_next] <= 1'b0;

      unique case (blk_state_q)
        BlkIdle: begin
          abort_q <= 1'b0;
          if (cmd_valid_i && live_q) begin
            cmd_q       <= cmd_i;
            ch_left_q   <= cmd_i.chan_mask;
            blk_state_q <= BlkRun;
          end
        end

        BlkRun: begin
          if ((!ch_any || abort_q) && all_idle && !claim) blk_state_q <= BlkFinish;
        end

        BlkFinish: begin
          if (cir_fire || abort_q) cir_hold_q.valid <= 1'b0;
          if ((!cir_hold_q.valid || abort_q) && rd_quiet && wr_idle) begin
            blk_state_q <= BlkIdle;
            done_valid_o <= 1'b1;
            done_o <= '{
                tag: cmd_q.tag,
                blk: cmd_q.blk,
                slot: cmd_q.slot,
                axi_error: rd_error || wr_error
            };
          end
        end

        default: blk_state_q <= BlkIdle;
      endcase
    end
  end

  // CONTEXT CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qr_start <= '0;
      for (int c = 0; c < Contexts; c++) begin
        state_q[c]       <= CtxIdle;
        ch_q[c]          <= '0;
        started_q[c]     <= 1'b0;
        cir_done_q[c]    <= 1'b0;
        atom_list_q[c]   <= '0;
        gain_fix_q[c]    <= '0;
        chosen_q[c]      <= '0;
        new_atom_q[c]    <= '0;
        cfo_info_q[c]    <= '0;
        energy_int_q[c]  <= '0;
        threshold_q[c]   <= FloatZero;
        scale_step_q[c]  <= '0;
        scale_index_q[c] <= '0;
        exp_max_q[c]     <= '0;
        exp_sum_q[c]     <= '0;
        gain_exp_q[c]    <= '0;
        resid_shift_q[c] <= '0;
      end
    end else begin
      qr_start <= '0;
      for (int c = 0; c < Contexts; c++) begin
        logic              mine_load;
        logic              mine_corr;
        logic              mine_mac;
        logic signed [9:0] gain_exponent;
        logic signed [9:0] exp_offset;
        logic        [3:0] sum_bits;
        logic signed [9:0] resid_shift;
        logic              finished;

        mine_load = load_busy_q && load_owner_q == 1'(c);
        mine_corr = corr_busy_q && corr_owner_q == 1'(c);
        mine_mac = mac_busy_q && mac_owner_q == 1'(c);
        gain_exponent = cplx_exponent(gain[c]);
        exp_offset = gain_exponent - exp_max_q[c] + 10'sd6;
        sum_bits = sum_log2(exp_sum_q[c]);
        resid_shift = 10'sd35 + 10'(GainGuardBits) - exp_max_q[c] - 10'(sum_bits);
        finished = (32'(chosen_q[c]) >= 32'(mode.s_max)) || float_less(energy[c], threshold_q[c]) ||
            abort_q;

        if ((load_grant && load_ctx == 1'(c)) || (corr_grant && corr_ctx == 1'(c)) ||
            (mac_grant && mac_ctx == 1'(c))) begin
          started_q[c] <= 1'b1;
        end

        // GAIN WALKS
        // Three walks over the gains: largest exponent, sum of magnitudes,
        // fixed point. The residual pass starts with the third walk, because
        // it reads gain i at least 26 cycles after its start and the walk
        // writes it i cycles after its own.
        if (state_q[c] == CtxScale || (state_q[c] == CtxResid && scale_step_q[c] == 2'd2)) begin
          scale_index_q[c] <= scale_index_q[c] + 1'b1;
          unique case (scale_step_q[c])
            2'd0: begin
              if (scale_index_q[c] < chosen_q[c] && gain_exponent > exp_max_q[c]) begin
                exp_max_q[c] <= gain_exponent;
              end
            end
            2'd1: begin
              if (scale_index_q[c] < chosen_q[c]) begin
                exp_sum_q[c] <= exp_sum_q[c] + ((exp_offset < 0) ? 13'd1 : (13'd1 << exp_offset));
              end
            end
            2'd2: begin
              if (scale_index_q[c] < chosen_q[c]) begin
                gain_fix_q[c][scale_index_q[c][PathWidth-1:0]] <= '{
                    re: float_to_fixed(gain[c].re, gain_exp_q[c] - 10'(GainGuardBits)),
                    im: float_to_fixed(gain[c].im, gain_exp_q[c] - 10'(GainGuardBits))
                };
              end
            end
            default: ;
          endcase
          if (scale_index_q[c] == chosen_q[c]) begin
            scale_index_q[c] <= '0;
            scale_step_q[c]  <= scale_step_q[c] + 1'b1;
            if (scale_step_q[c] == 2'd1) begin
              gain_exp_q[c] <= (exp_max_q[c] == -10'sd128) ? '0 :
                               exp_max_q[c] + 10'(sum_bits) - 10'sd19;
              resid_shift_q[c] <= (exp_max_q[c] == -10'sd128) ? 7'sd16 : clamp_shift(resid_shift);
              if (!finished) state_q[c] <= CtxResid;
            end
            if (scale_step_q[c] == 2'd2 && state_q[c] == CtxScale) state_q[c] <= CtxCir;
          end
        end

        unique case (state_q[c])
          CtxIdle: begin
            if (claim && claim_ctx == 1'(c)) begin
              ch_q[c]       <= ch_next;
              chosen_q[c]   <= '0;
              gain_exp_q[c] <= '0;
              gain_fix_q[c] <= '0;
              cir_done_q[c] <= 1'b0;
              started_q[c]  <= 1'b0;
              state_q[c]    <= CtxLoad;
            end
          end

          CtxLoad: begin
            if (mine_load && loaded) begin
              cfo_info_q[c]   <= load_info;
              energy_int_q[c] <= load_energy;
              state_q[c]      <= CtxPrep;
            end else if (abort_q && (!started_q[c] || (mine_load && rd_quiet))) begin
              state_q[c] <= CtxIdle;
            end
          end

          CtxPrep: begin
            if (threshold_valid && threshold_ctx == 1'(c)) begin
              threshold_q[c] <= threshold;
              started_q[c]   <= 1'b0;
              if (abort_q) begin
                state_q[c] <= CtxIdle;
              end else if (mode.s_max == '0 || float_less(energy_init, threshold)) begin
                state_q[c]       <= CtxCir;
                scale_index_q[c] <= '0;
              end else begin
                state_q[c] <= CtxFft;
              end
            end
          end

          CtxFft: begin
            if (mine_corr && argmax_done) begin
              new_atom_q[c] <= argmax_atom;
              started_q[c]  <= 1'b0;
              state_q[c]    <= abort_q ? CtxIdle : CtxColumn;
            end else if (abort_q && !started_q[c]) begin
              state_q[c] <= CtxIdle;
            end
          end

          CtxColumn: begin
            if (mine_mac && mac_done) begin
              started_q[c] <= 1'b0;
              if (abort_q) begin
                state_q[c] <= CtxIdle;
              end else begin
                atom_list_q[c][chosen_q[c][PathWidth-1:0]] <= new_atom_q[c];
                qr_start[c] <= 1'b1;
                state_q[c] <= CtxQr;
              end
            end else if (abort_q && !started_q[c]) begin
              state_q[c] <= CtxIdle;
            end
          end

          CtxQr: begin
            if (qr_done[c]) begin
              chosen_q[c]      <= chosen_q[c] + 1'b1;
              state_q[c]       <= CtxScale;
              scale_step_q[c]  <= '0;
              scale_index_q[c] <= '0;
              exp_max_q[c]     <= -10'sd128;
              exp_sum_q[c]     <= '0;
            end
          end

          CtxScale: ;

          CtxResid: begin
            if (mine_mac && mac_done) begin
              started_q[c] <= 1'b0;
              state_q[c]   <= abort_q ? CtxIdle : CtxFft;
            end else if (abort_q && !started_q[c]) begin
              state_q[c] <= CtxIdle;
            end
          end

          CtxCir: begin
            if (!mode.cir_enable || abort_q || scale_index_q[c] == chosen_q[c]) begin
              cir_done_q[c]    <= 1'b1;
              started_q[c]     <= 1'b0;
              scale_index_q[c] <= '0;
              state_q[c]       <= abort_q ? CtxIdle : CtxSynth;
            end else if (cir_more && cir_ctx == 1'(c) && (!cir_hold_q.valid || cir_fire)) begin
              scale_index_q[c] <= scale_index_q[c] + 1'b1;
            end
          end

          CtxSynth: begin
            if (started_q[c] && !mine_mac && h_idle) begin
              started_q[c] <= 1'b0;
              state_q[c]   <= abort_q ? CtxIdle : CtxInfo;
            end else if (abort_q && !started_q[c]) begin
              state_q[c] <= CtxIdle;
            end
          end

          CtxInfo: begin
            if (info_done) state_q[c] <= CtxIdle;
          end

          default: state_q[c] <= CtxIdle;
        endcase
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic      [(1 << (AtomWidth - 1))-1:0] chosen_bits_q[Contexts];  // at most 8,192 atoms
  eu_float_t                              energy_last_q[Contexts];

  for (genvar c = 0; c < Contexts; c++) begin : g_assert
    logic column_end;
    assign column_end = (state_q[c] == CtxColumn) && mac_done && mac_busy_q &&
                        (mac_owner_q == 1'(c)) && !abort_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chosen_bits_q[c] <= '0;
        energy_last_q[c] <= FloatZero;
      end else begin
        if (state_q[c] == CtxLoad) begin
          chosen_bits_q[c] <= '0;
        end else if (column_end) begin
          chosen_bits_q[c][new_atom_q[c][AtomWidth-2:0]] <= 1'b1;
        end
        if (threshold_valid && threshold_ctx == 1'(c)) energy_last_q[c] <= energy_init;
        if (qr_done[c]) energy_last_q[c] <= energy[c];
      end
    end

    a_atom_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !column_end || !chosen_bits_q[c][new_atom_q[c][AtomWidth-2:0]])
    else $error("channel %0d: atom %0d picked twice", ch_q[c], new_atom_q[c]);

    a_atom_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !column_end || (new_atom_q[c] <= atom_limit))
    else $error("channel %0d: atom outside the guard", ch_q[c]);

    a_energy_never_increases :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !qr_done[c] || !float_less(
        energy_last_q[c], energy[c]
    ))
    else $error("channel %0d: residual energy increased", ch_q[c]);
  end

  a_one_cir_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(state_q[0] == CtxCir && state_q[1] == CtxCir && cir_turn[0] && cir_turn[1] &&
      mode.cir_enable && !abort_q && chosen_q[0] != '0 && chosen_q[1] != '0))
  else $error("two channels send CIR entries at once");

  a_cir_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      cir_o.valid && !cir_ready_i && !abort_q
  ) || (cir_o.valid && $stable(
      cir_o.delay
  )))
  else $error("CIR entry changed before it was taken");

  a_done_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_valid_o || (rd_idle && wr_idle))
  else $error("done with reads outstanding");
`endif

endmodule
