// Control of one channel in flight, from its claim to its info beat, with the walks over its gains.
module eu_omp_ctx #(
    parameter  eu_pkg::eu_cfg_t Cfg       = eu_pkg::EuCfgDefault,
    localparam int unsigned     PathWidth = $clog2(Cfg.MaxPaths)
) (
    input logic clk_i,
    input logic rst_ni,
    input eu_pkg::eu_mode_t mode_i,
    input logic abort_i,
    input logic claim_i,
    input logic [2:0] ch_i,
    input logic grant_i,  // any shared unit
    input logic mine_load_i,
    input logic mine_corr_i,
    input logic mine_mac_i,
    input logic loaded_i,
    input logic rd_quiet_i,
    input eu_pkg::eu_info_cfo_t info_i,
    input logic [eu_omp_pkg::SumWidth-2:0] energy_int_i,
    input logic threshold_valid_i,
    input eu_pkg::eu_float_t threshold_i,
    input eu_pkg::eu_float_t energy_init_i,
    input logic argmax_done_i,
    input logic [eu_omp_pkg::AtomWidth-1:0] argmax_atom_i,
    input logic [eu_omp_pkg::AtomWidth-1:0] atom_limit_i,
    input logic mac_done_i,
    input logic qr_done_i,
    input logic qr_dependent_i,
    input eu_pkg::eu_float_t energy_i,
    input eu_omp_pkg::cplx_float_t gain_i,
    input logic cir_step_i,  // entry taken
    input logic h_idle_i,
    input logic info_done_i,
    output eu_omp_pkg::ctx_state_e state_o,
    output logic [2:0] ch_o,
    output logic started_o,  // unit granted
    output logic cir_done_o,
    output logic [Cfg.MaxPaths-1:0][eu_omp_pkg::AtomWidth-1:0] atom_list_o,
    output eu_omp_pkg::cplx_coef_t [Cfg.MaxPaths-1:0] gain_fix_o,
    output logic [PathWidth:0] chosen_o,
    output logic [eu_omp_pkg::AtomWidth-1:0] new_atom_o,
    output eu_pkg::eu_info_cfo_t info_o,
    output logic [eu_omp_pkg::SumWidth-2:0] energy_int_o,
    output eu_pkg::eu_float_t threshold_o,
    output logic [PathWidth:0] scale_index_o,
    output logic signed [9:0] gain_exp_o,
    output logic signed [6:0] resid_shift_o,
    output logic qr_start_o
);

  import eu_pkg::*;
  import eu_omp_pkg::*;

  typedef logic [PathWidth:0] count_t;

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

  // STATE
  ctx_state_e         state_q;
  logic               stop_q;  // dependent atom seen
  logic        [ 1:0] scale_step_q;
  logic signed [ 9:0] exp_max_q;
  logic        [12:0] exp_sum_q;
  logic signed [ 9:0] gain_exponent;
  logic signed [ 9:0] exp_offset;
  logic        [ 3:0] sum_bits;
  logic signed [ 9:0] resid_shift;
  logic               finished;

  assign state_o = state_q;
  assign gain_exponent = cplx_exponent(gain_i);
  assign exp_offset = gain_exponent - exp_max_q + 10'sd6;
  assign sum_bits = sum_log2(exp_sum_q);
  assign resid_shift = 10'sd35 + 10'(GainGuardBits) - exp_max_q - 10'(sum_bits);
  assign finished = (32'(chosen_o) >= 32'(mode_i.s_max)) || float_less(
      energy_i, threshold_o
  ) || stop_q || abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qr_start_o    <= 1'b0;
      state_q       <= CtxIdle;
      stop_q        <= 1'b0;
      ch_o          <= '0;
      started_o     <= 1'b0;
      cir_done_o    <= 1'b0;
      atom_list_o   <= '0;
      gain_fix_o    <= '0;
      chosen_o      <= '0;
      new_atom_o    <= '0;
      info_o        <= '0;
      energy_int_o  <= '0;
      threshold_o   <= FloatZero;
      scale_step_q  <= '0;
      scale_index_o <= '0;
      exp_max_q     <= '0;
      exp_sum_q     <= '0;
      gain_exp_o    <= '0;
      resid_shift_o <= '0;
    end else begin
      qr_start_o <= 1'b0;

      if (grant_i) started_o <= 1'b1;

      // GAIN WALKS
      // Three walks over the gains: largest exponent, sum of magnitudes,
      // fixed point. The residual pass starts with the third walk, because
      // it reads gain i at least 26 cycles after its start and the walk
      // writes it i cycles after its own.
      if (state_q == CtxScale || (state_q == CtxResid && scale_step_q == 2'd2)) begin
        scale_index_o <= scale_index_o + 1'b1;
        unique case (scale_step_q)
          2'd0: begin
            if (scale_index_o < chosen_o && gain_exponent > exp_max_q) begin
              exp_max_q <= gain_exponent;
            end
          end
          2'd1: begin
            if (scale_index_o < chosen_o) begin
              exp_sum_q <= exp_sum_q + ((exp_offset < 0) ? 13'd1 : (13'd1 << exp_offset));
            end
          end
          2'd2: begin
            if (scale_index_o < chosen_o) begin
              gain_fix_o[scale_index_o[PathWidth-1:0]] <= '{
                  re: float_to_fixed(gain_i.re, gain_exp_o - 10'(GainGuardBits)),
                  im: float_to_fixed(gain_i.im, gain_exp_o - 10'(GainGuardBits))
              };
            end
          end
          default: ;
        endcase
        if (scale_index_o == chosen_o) begin
          scale_index_o <= '0;
          scale_step_q  <= scale_step_q + 1'b1;
          if (scale_step_q == 2'd1) begin
            gain_exp_o <= (exp_max_q == -10'sd128) ? '0 : exp_max_q + 10'(sum_bits) - 10'sd19;
            resid_shift_o <= (exp_max_q == -10'sd128) ? 7'sd16 : clamp_shift(resid_shift);
            if (!finished) state_q <= CtxResid;
          end
          if (scale_step_q == 2'd2 && state_q == CtxScale) state_q <= CtxCir;
        end
      end

      unique case (state_q)
        CtxIdle: begin
          if (claim_i) begin
            ch_o       <= ch_i;
            chosen_o   <= '0;
            stop_q     <= 1'b0;
            gain_exp_o <= '0;
            gain_fix_o <= '0;
            cir_done_o <= 1'b0;
            started_o  <= 1'b0;
            state_q    <= CtxLoad;
          end
        end

        CtxLoad: begin
          if (mine_load_i && loaded_i) begin
            info_o       <= info_i;
            energy_int_o <= energy_int_i;
            state_q      <= CtxPrep;
          end else if (abort_i && (!started_o || (mine_load_i && rd_quiet_i))) begin
            state_q <= CtxIdle;
          end
        end

        CtxPrep: begin
          if (threshold_valid_i) begin
            threshold_o <= threshold_i;
            started_o   <= 1'b0;
            if (abort_i) begin
              state_q <= CtxIdle;
            end else if (mode_i.s_max == '0 || float_less(energy_init_i, threshold_i)) begin
              state_q       <= CtxCir;
              scale_index_o <= '0;
            end else begin
              state_q <= CtxFft;
            end
          end
        end

        CtxFft: begin
          if (mine_corr_i && argmax_done_i) begin
            new_atom_o <= argmax_atom_i;
            started_o  <= 1'b0;
            state_q    <= abort_i ? CtxIdle : CtxColumn;
          end else if (abort_i && !started_o) begin
            state_q <= CtxIdle;
          end
        end

        CtxColumn: begin
          if (mine_mac_i && mac_done_i) begin
            started_o <= 1'b0;
            if (abort_i) begin
              state_q <= CtxIdle;
            end else begin
              atom_list_o[chosen_o[PathWidth-1:0]] <= new_atom_o;
              qr_start_o <= 1'b1;
              state_q <= CtxQr;
            end
          end else if (abort_i && !started_o) begin
            state_q <= CtxIdle;
          end
        end

        // A dependent atom is left out of the list, and the gains walked
        // next are those of the atoms before it.
        CtxQr: begin
          if (qr_done_i) begin
            chosen_o      <= chosen_o + count_t'(!qr_dependent_i);
            stop_q        <= qr_dependent_i;
            state_q       <= CtxScale;
            scale_step_q  <= '0;
            scale_index_o <= '0;
            exp_max_q     <= -10'sd128;
            exp_sum_q     <= '0;
          end
        end

        CtxScale: ;

        CtxResid: begin
          if (mine_mac_i && mac_done_i) begin
            started_o <= 1'b0;
            state_q   <= abort_i ? CtxIdle : CtxFft;
          end else if (abort_i && !started_o) begin
            state_q <= CtxIdle;
          end
        end

        CtxCir: begin
          if (!mode_i.cir_enable || abort_i || scale_index_o == chosen_o) begin
            cir_done_o    <= 1'b1;
            started_o     <= 1'b0;
            scale_index_o <= '0;
            state_q       <= abort_i ? CtxIdle : CtxSynth;
          end else if (cir_step_i) begin
            scale_index_o <= scale_index_o + 1'b1;
          end
        end

        CtxSynth: begin
          if (started_o && !mine_mac_i && h_idle_i) begin
            started_o <= 1'b0;
            state_q   <= abort_i ? CtxIdle : CtxInfo;
          end else if (abort_i && !started_o) begin
            state_q <= CtxIdle;
          end
        end

        CtxInfo: begin
          if (info_done_i) state_q <= CtxIdle;
        end

        default: state_q <= CtxIdle;
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic      [(1 << (AtomWidth - 1))-1:0] chosen_bits_q;  // at most 8,192 atoms
  eu_float_t                              energy_last_q;
  logic                                   column_end;
  logic                                   past_guard;

  assign past_guard = (new_atom_o > atom_limit_i);

  assign column_end = (state_q == CtxColumn) && mine_mac_i && mac_done_i && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_bits_q <= '0;
      energy_last_q <= FloatZero;
    end else begin
      if (state_q == CtxLoad) begin
        chosen_bits_q <= '0;
      end else if (column_end) begin
        chosen_bits_q[new_atom_o[AtomWidth-2:0]] <= 1'b1;
      end
      if (threshold_valid_i) energy_last_q <= energy_init_i;
      if (qr_done_i) energy_last_q <= energy_i;
    end
  end

  a_atom_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !column_end || !chosen_bits_q[new_atom_o[AtomWidth-2:0]])
  else $error("channel %0d: atom %0d picked twice", ch_o, new_atom_o);

  a_atom_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !column_end || !past_guard)
  else $error("channel %0d: atom outside the guard", ch_o);

  a_energy_never_increases :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !qr_done_i || !float_less(
      energy_last_q, energy_i
  ))
  else $error("channel %0d: residual energy increased", ch_o);

  a_dependent_keeps_energy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(qr_done_i && qr_dependent_i) || (energy_i == energy_last_q))
  else $error("channel %0d: a dependent atom changed the residual energy", ch_o);

  a_chosen_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(chosen_o) <= 32'(Cfg.MaxPaths))
  else $error("channel %0d: more atoms than paths", ch_o);

  a_claim_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !claim_i || (state_q == CtxIdle))
  else $error("channel %0d: claimed while busy", ch_o);

  a_qr_start_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qr_start_o |-> (state_q == CtxQr))
  else $error("channel %0d: QR started outside its step", ch_o);
`endif

endmodule
