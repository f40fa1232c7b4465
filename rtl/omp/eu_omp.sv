// OMP channel estimator over the comb pilots of every active channel of a block.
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

  typedef enum logic [3:0] {
    StIdle,
    StChannel,
    StLoad,
    StPrep,
    StFft,
    StGram,
    StCorr,
    StQr,
    StScale,
    StResid,
    StCir,
    StSynth,
    StInfo,
    StFinish
  } state_e;

  // COMMAND AND MODE
  state_e                  state_q;
  eu_blk_cmd_t             cmd_q;
  logic        [      2:0] ch_q;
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

  // ATOMS AND GAINS
  atom_t        [        Paths-1:0] atom_list_q;
  cplx_coef_t   [        Paths-1:0] gain_fix_q;
  count_t                           chosen_q;
  atom_t                            new_atom_q;

  // PILOT READS
  logic                             load_start;
  logic                             loaded;
  logic                             rd_idle;
  logic                             rd_error;
  eu_info_cfo_t                     cfo_info_q;
  logic         [     SumWidth-2:0] energy_q;
  logic                             load_we;
  logic         [WordAddrWidth-1:0] load_addr;
  logic         [    WordWidth-1:0] load_word;

  eu_omp_load #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (load_start),
      .abort_i      (abort_q),
      .pilot_base_i (job_i.scratch_base + addr_t'(eu_off_pilot(mode, cmd_q.slot, ch_q))),
      .info_addr_i  (job_i.scratch_base + addr_t'(eu_off_info(cmd_q.slot)) + addr_t'({ch_q, 4'd0})),
      .pilots_i     (pilots),
      .loaded_o     (loaded),
      .idle_o       (rd_idle),
      .error_clear_i(cmd_valid_i && cmd_ready_o),
      .error_o      (rd_error),
      .info_o       (cfo_info_q),
      .energy_o     (energy_q),
      .word_we_o    (load_we),
      .word_addr_o  (load_addr),
      .word_o       (load_word),
      .rd_req_o     (rd_req_o),
      .rd_rsp_i     (rd_rsp_i)
  );

  // Y AND R ARRAYS
  logic                     mac_ram_re;
  logic                     stream_re;
  logic [WordAddrWidth-1:0] stream_addr;
  logic [              7:0] mac_ram_raddr;
  logic [    WordWidth-1:0] y_rdata;
  logic [    WordWidth-1:0] r_rdata;
  logic                     mac_r_we;
  logic [              7:0] mac_r_waddr;
  logic [    WordWidth-1:0] mac_r_wdata;

  logic                     y_ce;
  logic                     r_ce;
  logic [WordAddrWidth-1:0] r_addr;
  logic [    WordWidth-1:0] r_wdata;

  assign y_ce = load_we || mac_ram_re;
  assign r_ce = load_we || mac_ram_re || mac_r_we || stream_re;
  assign r_addr  = load_we ? load_addr :
                   mac_r_we ? WordAddrWidth'(mac_r_waddr) :
                   stream_re ? stream_addr : WordAddrWidth'(mac_ram_raddr);
  assign r_wdata = load_we ? load_word : mac_r_wdata;

  eu_ram_sp #(
      .Depth(Words),
      .Width(WordWidth)
  ) u_y (
      .clk_i  (clk_i),
      .ce_i   (y_ce),
      .we_i   (load_we),
      .addr_i (load_we ? load_addr : WordAddrWidth'(mac_ram_raddr)),
      .wdata_i(load_word),
      .rdata_o(y_rdata)
  );

  eu_ram_sp #(
      .Depth(Words),
      .Width(WordWidth)
  ) u_r (
      .clk_i  (clk_i),
      .ce_i   (r_ce),
      .we_i   (load_we || mac_r_we),
      .addr_i (r_addr),
      .wdata_i(r_wdata),
      .rdata_o(r_rdata)
  );

  // CORRELATION AND ARGMAX
  logic  corr_start;
  logic  argmax_done;
  atom_t argmax_atom;

  eu_omp_corr #(
      .Cfg(Cfg)
  ) u_corr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (corr_start),
      .log2n_i    (fft_log2),
      .words_i    (pilot_words),
      .limit_i    (atom_limit),
      .atom_list_i(atom_list_q),
      .chosen_i   (chosen_q),
      .ram_re_o   (stream_re),
      .ram_addr_o (stream_addr),
      .ram_rdata_i(r_rdata),
      .fft_req_o  (fft_req_o),
      .fft_rsp_i  (fft_rsp_i),
      .done_o     (argmax_done),
      .atom_o     (argmax_atom)
  );

  // MAC LANES
  logic                        mac_start;
  pass_e                       mac_pass;
  count_t                      mac_atoms;
  logic        [          9:0] mac_groups;
  logic        [         13:0] mac_count;
  logic                        mac_busy;
  logic                        mac_done;
  logic                        sum_we;
  logic                        sum_corr;
  logic        [PathWidth-1:0] sum_idx;
  cplx_float_t                 sum_value;
  logic                        h_valid;
  cplx16_t     [    Lanes-1:0] h_group;
  logic                        h_pop;
  logic signed [          6:0] resid_shift_q;
  logic                        pass_started_q;
  logic                        synth_pass;

  assign synth_pass = (state_q == StSynth);
  assign mac_pass   = (state_q == StGram) ? PassGram :
                      (state_q == StCorr) ? PassCorr :
                      (state_q == StResid) ? PassResid : PassSynth;
  assign mac_atoms  = (state_q == StCorr) ? count_t'(1) :
                      (state_q == StGram) ? chosen_q :
                      (chosen_q == '0) ? count_t'(1) : chosen_q;
  assign mac_groups = synth_pass ? 10'((16'd1 << mode.n_log2) >> 3) - 1'b1
                                  : 10'(pilot_words) - 1'b1;
  assign mac_count = synth_pass ? 14'(1) << mode.n_log2 : 14'(pilots);
  assign mac_start  = !pass_started_q && !mac_busy &&
                      (state_q inside {StGram, StCorr, StResid, StSynth});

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
      .start_i      (mac_start),
      .pass_i       (mac_pass),
      .atoms_i      (mac_atoms),
      .groups_i     (mac_groups),
      .count_i      (mac_count),
      .base_i       (mac_base),
      .upper_group_i(mac_upper_group),
      .upper_base_i (mac_upper_base),
      .step_log2_i  (synth_pass ? 4'd0 : mode.pilot_dp_log2),
      .phase_log2_i (phase_log2),
      .new_atom_i   (new_atom_q),
      .atom_list_i  (atom_list_q),
      .gain_list_i  (gain_fix_q),
      .scale_i      (resid_shift_q),
      .busy_o       (mac_busy),
      .done_o       (mac_done),
      .sum_we_o     (sum_we),
      .sum_corr_o   (sum_corr),
      .sum_idx_o    (sum_idx),
      .sum_o        (sum_value),
      .ram_re_o     (mac_ram_re),
      .ram_raddr_o  (mac_ram_raddr),
      .r_rdata_i    (r_rdata),
      .y_rdata_i    (y_rdata),
      .r_we_o       (mac_r_we),
      .r_waddr_o    (mac_r_waddr),
      .r_wdata_o    (mac_r_wdata),
      .h_valid_o    (h_valid),
      .h_o          (h_group),
      .h_pop_i      (h_pop)
  );

  // QR
  logic                        qr_start;
  logic                        qr_done;
  eu_float_t                   energy;
  eu_float_t                   threshold_q;
  eu_float_t                   pilots_float;
  logic                        energy_load;
  eu_float_t                   energy_init;
  logic        [PathWidth-1:0] gain_idx;
  cplx_float_t                 gain;

  assign pilots_float = int_to_float(SumWidth'(pilots), '0);
  assign energy_init  = int_to_float(SumWidth'(energy_q), '0);

  eu_omp_qr #(
      .Cfg(Cfg)
  ) u_qr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .energy_load_i(energy_load),
      .energy_i     (energy_init),
      .gram_we_i    (sum_we && !sum_corr),
      .gram_idx_i   (sum_idx),
      .gram_i       (sum_value),
      .corr_we_i    (sum_we && sum_corr),
      .corr_i       (sum_value),
      .start_i      (qr_start),
      .atom_i       (PathWidth'(chosen_q)),
      .pilots_i     (pilots_float),
      .busy_o       (),
      .done_o       (qr_done),
      .energy_o     (energy),
      .gain_idx_i   (gain_idx),
      .gain_o       (gain)
  );

  // STOP THRESHOLD
  // eta P sigma^2 in the units of the pilot mantissas, sigma^2 being absolute.
  logic              threshold_start_q;
  logic              threshold_valid;
  eu_float_t         threshold;
  eu_float_t         eta_pilots;
  logic signed [9:0] threshold_scale;

  assign threshold_scale = -10'sd8 - 10'(cfo_info_q.y_exp) - 10'(cfo_info_q.y_exp);
  assign eta_pilots = int_to_float(SumWidth'(28'(mode.omp_eta) * 28'(pilots)), threshold_scale);

  eu_fp_mul #(
      .tag_t(logic)
  ) u_threshold (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (threshold_start_q),
      .a_i     (eta_pilots),
      .b_i     (cfo_info_q.noise),
      .tag_i   (1'b0),
      .valid_o (threshold_valid),
      .result_o(threshold),
      .tag_o   ()
  );

  // GAIN SCALE
  // One exponent for every fixed-point gain, chosen so that the sum of
  // |re| + |im| over the paths stays below 2^15.
  logic        [ 1:0] scale_step_q;
  count_t             scale_index_q;
  logic signed [ 9:0] exp_max_q;
  logic        [12:0] exp_sum_q;
  logic signed [ 9:0] gain_exp_q;
  logic signed [ 9:0] gain_exponent;
  logic signed [ 9:0] exp_offset;
  logic        [ 3:0] sum_log2;

  // Right shift from the lane scale of A x to the scale of y.
  logic signed [ 9:0] resid_shift;
  assign resid_shift = 10'sd35 - exp_max_q - 10'(sum_log2);

  function automatic logic signed [6:0] clamp_shift(input logic signed [9:0] shift);
    if (shift > 10'sd63) return 7'sd63;
    if (shift < -10'sd63) return -7'sd63;
    return 7'(shift);
  endfunction

  assign gain_idx      = PathWidth'(scale_index_q);
  assign gain_exponent = cplx_exponent(gain);
  assign exp_offset    = gain_exponent - exp_max_q + 10'sd6;

  always_comb begin
    sum_log2 = '0;
    for (int b = 0; b < 13; b++) begin
      if ((13'd1 << b) < exp_sum_q) sum_log2 = 4'(b + 1);
    end
  end

  // WRITES AND CIR
  addr_t   h_base;
  addr_t   info_wr_addr;
  logic    wr_start;
  logic    h_idle;
  logic    info_valid;
  logic    info_done;
  logic    wr_idle;
  logic    wr_error;
  eu_info_omp_t omp_info;

  assign h_base = job_i.scratch_base + addr_t'(eu_off_h(mode, cmd_q.slot, ch_q));
  assign info_wr_addr = job_i.scratch_base + addr_t'(eu_off_info(
      cmd_q.slot
  )) + addr_t'({1'b1, ch_q, 4'd0});
  assign omp_info = '{
          reserved: '0,
          paths: 16'(chosen_q),
          flags: '0,
          h_exp: 8'(cfo_info_q.y_exp + 8'(gain_exp_q))
      };
  assign info_valid = (state_q == StInfo);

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

  // The entry in hold goes out once the next one is known, so the last
  // entry of the block can carry its flag.
  eu_cir_entry_t cir_hold_q;
  logic          cir_send;
  logic          cir_fire;
  eu_float_t     gain_re_abs;
  eu_float_t     gain_im_abs;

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

  assign gain_re_abs = scale_float(gain.re, cfo_info_q.y_exp);
  assign gain_im_abs = scale_float(gain.im, cfo_info_q.y_exp);
  assign cir_send    = cir_hold_q.valid &&
                       ((state_q == StCir && scale_index_q < chosen_q) || state_q == StFinish);
  assign cir_fire = cir_send && cir_ready_i;

  always_comb begin
    cir_o       = cir_hold_q;
    cir_o.valid = cir_send;
    cir_o.last  = (state_q == StFinish);
  end

  // CONTROL
  // No command is taken in the first cycle after reset.
  logic live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign cmd_ready_o = live_q && (state_q == StIdle);
  assign wr_start = (state_q == StChannel);
  assign corr_start  = (state_q == StPrep && threshold_valid && !abort_q &&
                        !(mode.s_max == '0 || float_less(
      energy_init, threshold
  ))) || (state_q == StResid && mac_done && !abort_q);
  assign load_start = (state_q == StChannel) && ch_any && !abort_q;
  assign energy_load = threshold_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= StIdle;
      cmd_q             <= '0;
      ch_q              <= '0;
      ch_left_q         <= '0;
      abort_q           <= 1'b0;
      threshold_start_q <= 1'b0;
      chosen_q          <= '0;
      new_atom_q        <= '0;
      pass_started_q    <= 1'b0;
      qr_start          <= 1'b0;
      scale_step_q      <= '0;
      scale_index_q     <= '0;
      exp_max_q         <= '0;
      exp_sum_q         <= '0;
      gain_exp_q        <= '0;
      resid_shift_q     <= '0;
      cir_hold_q        <= '0;
      atom_list_q       <= '0;
      gain_fix_q        <= '0;
      threshold_q       <= FloatZero;
      done_valid_o      <= 1'b0;
      done_o            <= '0;
    end else begin
      done_valid_o      <= 1'b0;
      threshold_start_q <= 1'b0;
      qr_start          <= 1'b0;

      // Abort is held for the command and ends at its done.
      if (abort_i && state_q != StIdle) abort_q <= 1'b1;

      if (mac_start) pass_started_q <= 1'b1;

      // Gains and atoms after every QR step
      if (state_q == StScale) begin
        scale_index_q <= scale_index_q + 1'b1;
        unique case (scale_step_q)
          2'd0:
          if (scale_index_q < chosen_q && gain_exponent > exp_max_q) exp_max_q <= gain_exponent;
          2'd1: begin
            if (scale_index_q < chosen_q) begin
              exp_sum_q <= exp_sum_q + ((exp_offset < 0) ? 13'd1 : (13'd1 << exp_offset));
            end
          end
          2'd2: begin
            if (scale_index_q < chosen_q)
              gain_fix_q[scale_index_q[PathWidth-1:0]] <= '{
                  re: float_to_fixed(gain.re, gain_exp_q),
                  im: float_to_fixed(gain.im, gain_exp_q)
              };
          end
          default: ;
        endcase
        if (scale_index_q == chosen_q) begin
          scale_index_q <= '0;
          scale_step_q  <= scale_step_q + 1'b1;
          if (scale_step_q == 2'd1) begin
            gain_exp_q    <= (exp_max_q == -10'sd128) ? '0 :
                             exp_max_q + 10'(sum_log2) - 10'sd19;
            resid_shift_q <= (exp_max_q == -10'sd128) ? 7'sd16 : clamp_shift(resid_shift);
          end
        end
      end

      unique case (state_q)
        StIdle: begin
          abort_q <= 1'b0;
          if (cmd_valid_i && live_q) begin
            cmd_q     <= cmd_i;
            ch_left_q <= cmd_i.chan_mask;
            state_q   <= StChannel;
          end
        end

        StChannel: begin
          chosen_q   <= '0;
          gain_exp_q <= '0;
          for (int i = 0; i < Paths; i++) gain_fix_q[i] <= '0;
          if (!ch_any || abort_q) begin
            state_q <= StFinish;
          end else begin
            ch_q               <= ch_next;
            ch_left_q[ch_next] <= 1'b0;
            state_q            <= StLoad;
          end
        end

        StLoad: begin
          if (abort_q && rd_idle) begin
            state_q <= StFinish;
          end else if (loaded) begin
            state_q           <= StPrep;
            threshold_start_q <= 1'b1;
          end
        end

        StPrep: begin
          if (abort_q) begin
            state_q <= StFinish;
          end else if (threshold_valid) begin
            threshold_q <= threshold;
            if (mode.s_max == '0 || float_less(energy_init, threshold)) begin
              state_q       <= StCir;
              scale_index_q <= '0;
            end else begin
              state_q <= StFft;
            end
          end
        end

        StFft: begin
          if (argmax_done) begin
            new_atom_q     <= argmax_atom;
            pass_started_q <= 1'b0;
            state_q        <= (chosen_q == '0) ? StCorr : StGram;
          end
        end

        StGram: begin
          if (mac_done) begin
            pass_started_q <= 1'b0;
            state_q        <= StCorr;
          end
        end

        StCorr: begin
          if (mac_done) begin
            atom_list_q[chosen_q[PathWidth-1:0]] <= new_atom_q;
            qr_start <= 1'b1;
            state_q <= StQr;
          end
        end

        StQr: begin
          if (qr_done) begin
            chosen_q      <= chosen_q + 1'b1;
            state_q       <= StScale;
            scale_step_q  <= '0;
            scale_index_q <= '0;
            exp_max_q     <= -10'sd128;
            exp_sum_q     <= '0;
          end
        end

        StScale: begin
          if (scale_step_q == 2'd2 && scale_index_q == chosen_q) begin
            pass_started_q <= 1'b0;
            if ((32'(chosen_q) >= 32'(mode.s_max)) || float_less(
                    energy, threshold_q
                ) || abort_q) begin
              state_q       <= StCir;
              scale_index_q <= '0;
            end else begin
              state_q <= StResid;
            end
          end
        end

        StResid: begin
          if (mac_done && abort_q) begin
            state_q <= StFinish;
          end else if (mac_done) begin
            state_q <= StFft;
          end
        end

        StCir: begin
          if (!mode.cir_enable || abort_q || scale_index_q == chosen_q) begin
            state_q        <= StSynth;
            pass_started_q <= 1'b0;
            scale_index_q  <= '0;
          end else if (!cir_hold_q.valid || cir_fire) begin
            cir_hold_q <= '{
                valid: 1'b1,
                ch: ch_q,
                delay: atom_list_q[scale_index_q[PathWidth-1:0]],
                gain_re: gain_re_abs,
                gain_im: gain_im_abs,
                last: 1'b0
            };
            scale_index_q <= scale_index_q + 1'b1;
          end
        end

        StSynth: begin
          if (pass_started_q && !mac_busy && h_idle) begin
            state_q <= abort_q ? StChannel : StInfo;
          end
        end

        StInfo: begin
          if (info_done) state_q <= StChannel;
        end

        StFinish: begin
          if (cir_fire || abort_q) cir_hold_q.valid <= 1'b0;
          if ((!cir_hold_q.valid || abort_q) && rd_idle && wr_idle) begin
            state_q <= StIdle;
            done_valid_o <= 1'b1;
            done_o <= '{
                tag: cmd_q.tag,
                blk: cmd_q.blk,
                slot: cmd_q.slot,
                axi_error: rd_error || wr_error
            };
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [(1 << (AtomWidth - 1))-1:0] chosen_bits_q;  // at most 8,192 atoms

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_bits_q <= '0;
    end else if (state_q == StChannel) begin
      chosen_bits_q <= '0;
    end else if (state_q == StCorr && mac_done) begin
      chosen_bits_q[new_atom_q[AtomWidth-2:0]] <= 1'b1;
    end
  end

  a_atom_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(state_q == StCorr && mac_done) ||
      (!chosen_bits_q[new_atom_q[AtomWidth-2:0]]))
  else $error("atom %0d picked twice", new_atom_q);

  a_atom_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(state_q == StCorr && mac_done) ||
      (new_atom_q <= atom_limit))
  else $error("atom outside the guard");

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
