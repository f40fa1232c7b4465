// Null-bin energy and noise estimate of one transform in floating point, and its info record.
module eu_cfo_noise #(
    parameter eu_pkg::eu_cfg_t Cfg = eu_pkg::EuCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drain_i,
    input logic flush_i,
    input logic end_i,  // last bin of a transform
    input logic [eu_cfo_pkg::PowerWidth-1:0] power_i,
    input logic [eu_cfo_pkg::CountWidth-1:0] count_i,
    input logic signed [6:0] exp_i,
    input logic signed [4:0] shift_i,
    input logic mismatch_i,
    input eu_cfo_pkg::eval_t eval_i,
    input logic [7:0] cfo_index_i,
    output logic busy_o,
    output logic quiet_o,
    output logic info_valid_o,
    input logic info_ready_i,
    output logic [2:0] info_ch_o,
    output eu_pkg::eu_info_cfo_t info_o,
    output logic point_done_o,
    output eu_cfo_pkg::eval_t point_eval_o,
    output eu_pkg::eu_float_t point_energy_o
);

  import eu_pkg::*;
  import eu_cfo_pkg::*;

  localparam int unsigned QuoWidth = PowerWidth + 13;

  function automatic logic [5:0] lead_zeros49(logic [PowerWidth-1:0] value);
    logic [5:0] count;
    count = 6'(PowerWidth);
    for (int i = 0; i < PowerWidth; i++) begin
      if (value[i]) count = 6'(PowerWidth - 1 - i);
    end
    return count;
  endfunction

  function automatic logic [5:0] lead_zeros62(logic [QuoWidth-1:0] value);
    logic [5:0] count;
    count = 6'(QuoWidth);
    for (int i = 0; i < QuoWidth; i++) begin
      if (value[i]) count = 6'(QuoWidth - 1 - i);
    end
    return count;
  endfunction

  function automatic logic signed [15:0] offset16(offset_t value);
    if (value > 18'sd32767) return 16'sd32767;
    if (value < -18'sd32768) return -16'sd32768;
    return value[15:0];
  endfunction

  // CONVERSION
  typedef enum logic [3:0] {
    FsmIdle,
    FsmLeading,
    FsmNormal,
    FsmAdd,
    FsmAddWait,
    FsmDivide,
    FsmDivWait,
    FsmQuoLeading,
    FsmQuoNormal,
    FsmInfo
  } fsm_e;

  fsm_e                         fsm_q;
  logic        [PowerWidth-1:0] hold_power_q;
  logic        [CountWidth-1:0] hold_count_q;
  logic signed [           6:0] hold_exp_q;
  logic signed [           4:0] hold_shift_q;
  logic                         hold_mismatch_q;
  eval_t                        hold_eval_q;
  logic        [           5:0] lead_q;
  logic        [           5:0] quo_lead_q;
  logic        [  QuoWidth-1:0] quo_q;
  eu_float_t                    channel_energy_q;
  eu_float_t                    energy_q;
  eu_float_t                    noise_q;
  logic                         point_done_q;
  logic                         add_valid;
  logic                         add_done;
  eu_float_t                    add_result;
  logic                         div_start;
  logic                         div_busy;
  logic                         div_done;
  logic        [  QuoWidth-1:0] div_quo;
  logic signed [           9:0] power_exp;
  logic                         fsm_busy;

  assign fsm_busy  = (fsm_q != FsmIdle);
  assign power_exp = 10'sd175 + 10'(hold_exp_q) + 10'(hold_exp_q) - 10'(lead_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_q        <= FsmIdle;
      point_done_q <= 1'b0;
      energy_q     <= '0;
    end else if (flush_i) begin
      fsm_q        <= FsmIdle;
      point_done_q <= 1'b0;
    end else begin
      point_done_q <= 1'b0;
      unique case (fsm_q)
        FsmIdle: begin
          if (end_i) begin
            fsm_q <= FsmLeading;
          end
        end
        FsmLeading: begin
          fsm_q <= FsmNormal;
        end
        FsmNormal: begin
          fsm_q <= hold_eval_q.demod ? FsmDivide : FsmAdd;
        end
        // A first channel restarts the sum, which also drops a speculative channel that the
        // search did not take.
        FsmAdd: begin
          if (hold_eval_q.first_ch) begin
            energy_q     <= channel_energy_q;
            fsm_q        <= FsmIdle;
            point_done_q <= 1'b1;
          end else begin
            fsm_q <= FsmAddWait;
          end
        end
        FsmAddWait: begin
          if (add_done) begin
            energy_q     <= add_result;
            fsm_q        <= FsmIdle;
            point_done_q <= 1'b1;
          end
        end
        FsmDivide: begin
          fsm_q <= (hold_count_q == '0) ? FsmInfo : FsmDivWait;
        end
        FsmDivWait: begin
          if (div_done) begin
            fsm_q <= FsmQuoLeading;
          end
        end
        FsmQuoLeading: begin
          fsm_q <= FsmQuoNormal;
        end
        FsmQuoNormal: begin
          fsm_q <= FsmInfo;
        end
        FsmInfo: begin
          if (info_ready_i || drain_i) begin
            fsm_q        <= FsmIdle;
            point_done_q <= hold_eval_q.last_ch;
          end
        end
        default: begin
          fsm_q <= FsmIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_i && !fsm_busy) begin
      hold_power_q    <= power_i;
      hold_count_q    <= count_i;
      hold_exp_q      <= exp_i;
      hold_shift_q    <= shift_i;
      hold_mismatch_q <= mismatch_i;
      hold_eval_q     <= eval_i;
    end
    if (fsm_q == FsmLeading) begin
      lead_q <= lead_zeros49(hold_power_q);
    end
    if (fsm_q == FsmNormal) begin
      hold_power_q <= hold_power_q << lead_q;
      if (hold_power_q == '0) begin
        channel_energy_q <= '0;
      end else begin
        channel_energy_q.sign <= 1'b0;
        channel_energy_q.exp  <= 8'(power_exp);
        channel_energy_q.frac <= 23'((hold_power_q << lead_q) >> (PowerWidth - 24));
      end
    end
    if (div_done) begin
      quo_q <= div_quo;
    end
    if (fsm_q == FsmQuoLeading) begin
      quo_lead_q <= lead_zeros62(quo_q);
    end
    if (fsm_q == FsmDivide && hold_count_q == '0) begin
      noise_q <= '0;
    end
    if (fsm_q == FsmQuoNormal) begin
      noise_q.sign <= 1'b0;
      noise_q.exp  <= 8'(power_exp - 10'(quo_lead_q));
      noise_q.frac <= 23'((quo_q << quo_lead_q) >> (QuoWidth - 24));
    end
  end

  assign add_valid = (fsm_q == FsmAdd) && !hold_eval_q.first_ch;

  eu_fp_add u_energy_add (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (add_valid),
      .a_i     (energy_q),
      .b_i     (channel_energy_q),
      .sub_i   (1'b0),
      .tag_i   (1'b0),
      .valid_o (add_done),
      .result_o(add_result),
      .tag_o   ()
  );

  // The numerator is normalized first, so the quotient keeps at least 49 bits.
  assign div_start = (fsm_q == FsmDivide) && (hold_count_q != '0);

  eu_div #(
      .NumWidth(QuoWidth),
      .DenWidth(CountWidth),
      .QuoWidth(QuoWidth)
  ) u_noise_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .num_i     ({hold_power_q, 13'd0}),
      .den_i     (hold_count_q),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .quo_o     (div_quo),
      .rem_o     (),
      .div_zero_o()
  );

  assign busy_o = fsm_busy;
  assign quiet_o = !fsm_busy && !div_busy;

  // OUTPUTS
  assign point_done_o = point_done_q && !drain_i;
  assign point_eval_o = hold_eval_q;
  assign point_energy_o = energy_q;

  assign info_valid_o = (fsm_q == FsmInfo) && !drain_i;
  assign info_ch_o = hold_eval_q.ch;
  assign info_o.reserved = '0;
  assign info_o.cfo_offset = offset16(hold_eval_q.offset);
  assign info_o.noise = noise_q;
  assign info_o.flags = {15'd0, hold_mismatch_q};
  assign info_o.cfo_index = cfo_index_i;
  assign info_o.y_exp = 8'(hold_exp_q) + 8'(hold_shift_q);

  // ASSERTIONS
  a_end_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(end_i && fsm_busy))
  else $error("eu_cfo_noise: transform ended while the previous one converts");

endmodule
