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

  // RESET RELEASE
  logic rst_n;

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Paths = Cfg.MaxPaths;
  localparam int unsigned PathWidth = $clog2(Paths);
  localparam int unsigned WordWidth = Lanes * 2 * CoefWidth;
  localparam int unsigned Words = (1 << Cfg.MaxPilotsLog2) / Lanes;
  localparam int unsigned WordAddrWidth = $clog2(Words);

  typedef logic [AtomWidth-1:0] atom_t;
  typedef logic [PathWidth:0] count_t;

  // CONTEXT OUTPUTS
  ctx_state_e   [Contexts-1:0]               state_q;
  logic         [Contexts-1:0][         2:0] ch_q;
  logic         [Contexts-1:0]               started_q;  // resource granted
  logic         [Contexts-1:0]               cir_done_q;
  atom_t        [Contexts-1:0][   Paths-1:0] atom_list_q;
  cplx_coef_t   [Contexts-1:0][   Paths-1:0] gain_fix_q;
  count_t       [Contexts-1:0]               chosen_q;
  atom_t        [Contexts-1:0]               new_atom_q;
  eu_info_cfo_t [Contexts-1:0]               cfo_info_q;
  logic         [Contexts-1:0][SumWidth-2:0] energy_int_q;
  eu_float_t    [Contexts-1:0]               threshold_q;
  count_t       [Contexts-1:0]               scale_index_q;
  logic signed  [Contexts-1:0][         9:0] gain_exp_q;
  logic signed  [Contexts-1:0][         6:0] resid_shift_q;

  // BLOCK AND UNIT STATUS
  eu_blk_cmd_t                               cmd_q;  // read by the top-level trace
  logic                                      abort_q;
  logic                                      cmd_take;
  logic                                      claim;
  logic                                      claim_ctx;
  logic         [         2:0]               ch_next;
  logic                                      load_grant;
  logic                                      load_ctx;
  logic                                      load_busy_q;
  logic                                      load_owner_q;
  logic                                      corr_grant;
  logic                                      corr_ctx;
  logic                                      corr_busy_q;
  logic                                      corr_owner_q;
  logic                                      mac_grant;
  logic                                      mac_ctx;
  logic                                      mac_busy_q;
  logic                                      mac_owner_q;
  logic                                      out_busy_q;
  logic                                      out_owner_q;
  logic                                      cir_finish;
  logic                                      loaded;
  logic                                      rd_idle;
  logic                                      rd_quiet;
  logic                                      rd_error;
  logic                                      argmax_done;
  logic                                      mac_done;
  logic                                      info_done;
  logic                                      wr_idle;
  logic                                      wr_error;
  logic                                      cir_pending;

  // JOB RECORD
  logic                                      job_ready;
  eu_mode_t                                  mode;
  logic         [        11:0]               pilots;
  logic         [         8:0]               pilot_words;  // ceil(P / 8)
  logic         [         3:0]               fft_log2;
  logic         [         3:0]               phase_log2;
  atom_t                                     atom_limit;
  eu_float_t                                 eta_pilots;
  addr_t        [Contexts-1:0]               ctx_pilot_base;
  addr_t        [Contexts-1:0]               ctx_h_base;
  addr_t        [Contexts-1:0]               ctx_info_rd;
  addr_t        [Contexts-1:0]               ctx_info_wr;

  eu_omp_job #(
      .Cfg(Cfg)
  ) u_job (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .load_i        (cmd_take),
      .job_i         (job_i),
      .slot_i        (cmd_i.slot),
      .ch_i          (ch_q),
      .ready_o       (job_ready),
      .mode_o        (mode),
      .pilots_o      (pilots),
      .pilot_words_o (pilot_words),
      .fft_log2_o    (fft_log2),
      .phase_log2_o  (phase_log2),
      .atom_limit_o  (atom_limit),
      .eta_pilots_o  (eta_pilots),
      .pilot_base_o  (ctx_pilot_base),
      .h_base_o      (ctx_h_base),
      .info_rd_addr_o(ctx_info_rd),
      .info_wr_addr_o(ctx_info_wr)
  );

  // BLOCK CONTROL
  eu_omp_blk u_blk (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .abort_i      (abort_i),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready_o),
      .cmd_i        (cmd_i),
      .cmd_take_o   (cmd_take),
      .cmd_o        (cmd_q),
      .done_valid_o (done_valid_o),
      .done_o       (done_o),
      .abort_o      (abort_q),
      .state_i      (state_q),
      .ch_i         (ch_q),
      .started_i    (started_q),
      .job_ready_i  (job_ready),
      .claim_o      (claim),
      .claim_ctx_o  (claim_ctx),
      .ch_next_o    (ch_next),
      .loaded_i     (loaded),
      .rd_quiet_i   (rd_quiet),
      .rd_error_i   (rd_error),
      .argmax_done_i(argmax_done),
      .mac_done_i   (mac_done),
      .info_done_i  (info_done),
      .wr_idle_i    (wr_idle),
      .wr_error_i   (wr_error),
      .cir_pending_i(cir_pending),
      .load_grant_o (load_grant),
      .load_ctx_o   (load_ctx),
      .load_busy_o  (load_busy_q),
      .load_owner_o (load_owner_q),
      .corr_grant_o (corr_grant),
      .corr_ctx_o   (corr_ctx),
      .corr_busy_o  (corr_busy_q),
      .corr_owner_o (corr_owner_q),
      .mac_grant_o  (mac_grant),
      .mac_ctx_o    (mac_ctx),
      .mac_busy_o   (mac_busy_q),
      .mac_owner_o  (mac_owner_q),
      .out_busy_o   (out_busy_q),
      .out_owner_o  (out_owner_q),
      .finish_o     (cir_finish)
  );

  // PILOT READS
  mem_req_t                         load_rd_req;
  mem_rsp_t                         load_rd_rsp;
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
      .rst_ni(rst_n),
      .start_i(load_grant),
      .abort_i(abort_q),
      .pilot_base_i(ctx_pilot_base[load_ctx]),
      .info_addr_i(ctx_info_rd[load_ctx]),
      .pilots_i(pilots),
      .loaded_o(loaded),
      .idle_o(rd_idle),
      .error_clear_i(cmd_take),
      .error_o(rd_error),
      .info_o(load_info),
      .energy_o(load_energy),
      .word_we_o(load_we),
      .word_addr_o(load_addr),
      .word_o(load_word),
      .rd_req_o(load_rd_req),
      .rd_rsp_i(load_rd_rsp)
  );

  // An AR that was raised before an abort is still owed, so the port is quiet
  // only once it is taken and answered. The loader counts a burst once the
  // slice has it.
  assign rd_quiet = rd_idle && !load_rd_req.ar_valid;

  // CORRELATION AND ARGMAX
  logic                      stream_re;
  logic  [WordAddrWidth-1:0] stream_addr;
  logic  [    WordWidth-1:0] stream_rdata;
  atom_t                     argmax_atom;

  eu_omp_corr #(
      .Cfg(Cfg)
  ) u_corr (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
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
      .rst_ni       (rst_n),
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
  // eta P 2^-8 comes from the job stage, and 2^(-2 y_exp) is applied to its
  // exponent as the pilots finish.
  logic              threshold_want_q;  // product waiting for the QR multiplier
  logic              threshold_take;
  logic              threshold_ctx_q;
  logic              threshold_valid;
  logic              threshold_ctx;
  eu_float_t         threshold;
  eu_float_t         eta_scaled_q;
  logic signed [9:0] eta_exponent;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      threshold_want_q <= 1'b0;
      threshold_ctx_q  <= 1'b0;
    end else if (loaded) begin
      threshold_want_q <= 1'b1;
      threshold_ctx_q  <= load_owner_q;
    end else if (threshold_take) begin
      threshold_want_q <= 1'b0;
    end
  end

  assign eta_exponent = 10'(eta_pilots.exp) - 10'(load_info.y_exp) - 10'(load_info.y_exp);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      eta_scaled_q <= FloatZero;
    end else if (loaded) begin
      eta_scaled_q <= eta_pilots;
      if (eta_pilots.exp == '0 || eta_exponent <= 0) begin
        eta_scaled_q <= FloatZero;
      end else if (eta_exponent > 10'sd254) begin
        eta_scaled_q.exp  <= 8'd254;
        eta_scaled_q.frac <= '1;
      end else begin
        eta_scaled_q.exp <= 8'(eta_exponent);
      end
    end
  end


  // QR
  logic        [Contexts-1:0]                qr_start;
  logic        [Contexts-1:0]                qr_done;
  logic        [Contexts-1:0]                qr_dependent;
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
      .rst_ni       (rst_n),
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
      .dependent_o  (qr_dependent),
      .energy_o     (energy),
      .gain_idx_i   (gain_idx),
      .gain_o       (gain),
      .ext_valid_i  (threshold_want_q),
      .ext_a_i      (eta_scaled_q),
      .ext_b_i      (cfo_info_q[threshold_ctx_q].noise),
      .ext_ctx_i    (threshold_ctx_q),
      .ext_take_o   (threshold_take),
      .ext_valid_o  (threshold_valid),
      .ext_result_o (threshold),
      .ext_ctx_o    (threshold_ctx)
  );
  // WRITES
  mem_req_t     out_wr_req;
  mem_rsp_t     out_wr_rsp;
  logic         wr_start;
  logic         h_idle;
  logic         info_valid;
  addr_t        h_base;
  addr_t        info_wr_addr;
  eu_info_omp_t omp_info;
  logic         out_ctx;

  assign out_ctx = out_busy_q ? out_owner_q : mac_ctx;
  assign wr_start = mac_grant && synth_pass;
  assign h_base = ctx_h_base[out_ctx];
  assign info_wr_addr = ctx_info_wr[out_ctx];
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
      .rst_ni       (rst_n),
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
      .error_clear_i(cmd_take),
      .error_o      (wr_error),
      .wr_req_o     (out_wr_req),
      .wr_rsp_i     (out_wr_rsp)
  );

  // PORT SLICES
  eu_omp_slices #(
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_slices (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .rd_req_i(load_rd_req),
      .rd_rsp_o(load_rd_rsp),
      .wr_req_i(out_wr_req),
      .wr_rsp_o(out_wr_rsp),
      .rd_req_o(rd_req_o),
      .rd_rsp_i(rd_rsp_i),
      .wr_req_o(wr_req_o),
      .wr_rsp_i(wr_rsp_i)
  );

  // CIR
  logic        [Contexts-1:0]      cir_step;
  atom_t       [Contexts-1:0]      cir_atom;
  logic signed [Contexts-1:0][7:0] cir_y_exp;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      cir_atom[c]  = atom_list_q[c][scale_index_q[c][PathWidth-1:0]];
      cir_y_exp[c] = cfo_info_q[c].y_exp;
    end
  end

  eu_omp_cir #(
      .Cfg(Cfg)
  ) u_cir (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .enable_i   (mode.cir_enable),
      .abort_i    (abort_q),
      .finish_i   (cir_finish),
      .state_i    (state_q),
      .ch_i       (ch_q),
      .cir_done_i (cir_done_q),
      .index_i    (scale_index_q),
      .chosen_i   (chosen_q),
      .atom_i     (cir_atom),
      .gain_i     (gain),
      .y_exp_i    (cir_y_exp),
      .step_o     (cir_step),
      .pending_o  (cir_pending),
      .cir_o      (cir_o),
      .cir_ready_i(cir_ready_i)
  );

  // CONTEXTS
  for (genvar c = 0; c < Contexts; c++) begin : g_ctx
    logic grant;
    assign grant = (load_grant && load_ctx == 1'(c)) || (corr_grant && corr_ctx == 1'(c)) ||
        (mac_grant && mac_ctx == 1'(c));

    eu_omp_ctx #(
        .Cfg(Cfg)
    ) u_ctx (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .mode_i           (mode),
        .abort_i          (abort_q),
        .claim_i          (claim && claim_ctx == 1'(c)),
        .ch_i             (ch_next),
        .grant_i          (grant),
        .mine_load_i      (load_busy_q && load_owner_q == 1'(c)),
        .mine_corr_i      (corr_busy_q && corr_owner_q == 1'(c)),
        .mine_mac_i       (mac_busy_q && mac_owner_q == 1'(c)),
        .loaded_i         (loaded),
        .rd_quiet_i       (rd_quiet),
        .info_i           (load_info),
        .energy_int_i     (load_energy),
        .threshold_valid_i(threshold_valid && threshold_ctx == 1'(c)),
        .threshold_i      (threshold),
        .energy_init_i    (energy_init),
        .argmax_done_i    (argmax_done),
        .argmax_atom_i    (argmax_atom),
        .atom_limit_i     (atom_limit),
        .mac_done_i       (mac_done),
        .qr_done_i        (qr_done[c]),
        .qr_dependent_i   (qr_dependent[c]),
        .energy_i         (energy[c]),
        .gain_i           (gain[c]),
        .cir_step_i       (cir_step[c]),
        .h_idle_i         (h_idle),
        .info_done_i      (info_done),
        .state_o          (state_q[c]),
        .ch_o             (ch_q[c]),
        .started_o        (started_q[c]),
        .cir_done_o       (cir_done_q[c]),
        .atom_list_o      (atom_list_q[c]),
        .gain_fix_o       (gain_fix_q[c]),
        .chosen_o         (chosen_q[c]),
        .new_atom_o       (new_atom_q[c]),
        .info_o           (cfo_info_q[c]),
        .energy_int_o     (energy_int_q[c]),
        .threshold_o      (threshold_q[c]),
        .scale_index_o    (scale_index_q[c]),
        .gain_exp_o       (gain_exp_q[c]),
        .resid_shift_o    (resid_shift_q[c]),
        .qr_start_o       (qr_start[c])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The job stage keeps eta P, and the context its noise word, until the
  // threshold is taken.
  a_threshold_taken :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(loaded && threshold_want_q))
  else $error("channel loaded before the stop threshold of the last one was taken");

  a_loaded_owned :
  assert property (@(posedge clk_i) disable iff (!rst_n) !loaded || load_busy_q)
  else $error("pilot load ended with no load granted");

  a_ar_slice_empty :
  assert property (@(posedge clk_i) disable iff (!rst_n) !done_valid_o || !rd_req_o.ar_valid)
  else $error("done with an AR in its slice");

  a_w_slice_empty :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !done_valid_o || !(wr_req_o.aw_valid || wr_req_o.w_valid))
  else $error("done with an AW or W beat in its slice");

  a_done_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n) !done_valid_o || (rd_idle && wr_idle))
  else $error("done with reads outstanding");

`endif

endmodule
