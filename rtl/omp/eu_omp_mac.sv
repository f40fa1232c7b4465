// Eight complex MAC lanes for the Gram, correlation, residual and frequency response passes.
module eu_omp_mac #(
    parameter  eu_pkg::eu_cfg_t Cfg       = eu_pkg::EuCfgDefault,
    parameter  int unsigned     Credits   = 16,
    localparam int unsigned     PathWidth = $clog2(Cfg.MaxPaths),
    localparam int unsigned     WordWidth = eu_omp_pkg::Lanes * 2 * eu_omp_pkg::CoefWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input eu_omp_pkg::pass_e pass_i,
    input logic [PathWidth:0] atoms_i,
    input logic [9:0] groups_i,  // minus one
    input logic [13:0] count_i,  // valid lanes in all
    input logic [eu_omp_pkg::PhaseWidth-1:0] base_i,
    input logic [9:0] upper_group_i,  // first group on upper_base_i
    input logic [eu_omp_pkg::PhaseWidth-1:0] upper_base_i,
    input logic [3:0] step_log2_i,
    input logic [3:0] phase_log2_i,
    input logic [eu_omp_pkg::AtomWidth-1:0] new_atom_i,
    input logic [Cfg.MaxPaths-1:0][eu_omp_pkg::AtomWidth-1:0] atom_list_i,
    input eu_omp_pkg::cplx_coef_t [Cfg.MaxPaths-1:0] gain_list_i,
    input logic signed [6:0] scale_i,  // residual right shift
    output logic busy_o,
    output logic done_o,
    // Gram entries and the correlation
    output logic sum_we_o,
    output logic sum_corr_o,
    output logic [PathWidth-1:0] sum_idx_o,
    output eu_omp_pkg::cplx_float_t sum_o,
    // y and r words
    output logic ram_re_o,
    output logic [7:0] ram_raddr_o,
    input logic [WordWidth-1:0] r_rdata_i,
    input logic [WordWidth-1:0] y_rdata_i,
    output logic r_we_o,
    output logic [7:0] r_waddr_o,
    output logic [WordWidth-1:0] r_wdata_o,
    // frequency response, eight bins a word
    output logic h_valid_o,
    output eu_pkg::cplx16_t [eu_omp_pkg::Lanes-1:0] h_o,
    input logic h_pop_i
);

  import eu_omp_pkg::*;
  import eu_pkg::eu_float_t;

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [PathWidth-1:0] path_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  typedef struct packed {
    pass_e      pass;
    logic [9:0] group;
    path_t      atom;
    logic       first;
    logic       last;
  } lane_tag_t;

  localparam int unsigned PhasorLatency = 25;
  localparam int unsigned PipeDepth = PhasorLatency + 7;  // to the last sum, r or H write

  // ISSUE
  logic         active_q;
  pass_e        pass_q;
  logic   [9:0] group_q;
  path_t        atom_q;
  logic   [5:0] credit_q;
  logic         credit_taken_q;
  logic         issue;
  logic         issue_hold;  // H group waiting for a credit or its slot
  logic         issue_last;
  logic         group_outer;
  logic         atom_end;
  logic         group_end;
  phase_t       delay;
  logic   [5:0] inflight_q;

  assign group_outer = (pass_q == PassResid) || (pass_q == PassSynth);
  assign atom_end    = ({1'b0, atom_q} + 1'b1 == atoms_i);
  assign group_end   = (group_q == groups_i);
  assign issue_last  = atom_end && group_end;
  assign issue_hold  = (pass_q == PassSynth) && atom_end && (credit_q == '0 || credit_taken_q);
  assign issue       = active_q && !issue_hold;

  // The last atom of a Gram pass is the new atom itself, and its sum is the
  // correlation with r, so one pass gives the whole column.
  pass_e item_pass;
  assign item_pass = (pass_q == PassGram && atom_end) ? PassCorr : pass_q;

  always_comb begin
    unique case (item_pass)
      PassGram: delay = phase_t'(atom_list_i[atom_q]) - phase_t'(new_atom_i);
      PassCorr: delay = phase_t'(new_atom_i);
      default:  delay = -phase_t'(atom_list_i[atom_q]);
    endcase
  end

  lane_tag_t issue_tag;
  assign issue_tag = '{
          pass: item_pass,
          group: group_q,
          atom: atom_q,
          first: group_outer ? (atom_q == '0) : (group_q == '0),
          last: group_outer ? atom_end : group_end
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      pass_q   <= PassGram;
      group_q  <= '0;
      atom_q   <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      pass_q   <= pass_i;
      group_q  <= '0;
      atom_q   <= '0;
    end else if (issue) begin
      if (issue_last) active_q <= 1'b0;
      if (group_outer) begin
        atom_q <= atom_end ? '0 : atom_q + 1'b1;
        if (atom_end) group_q <= group_q + 1'b1;
      end else begin
        group_q <= group_end ? '0 : group_q + 1'b1;
        if (group_end) atom_q <= atom_q + 1'b1;
      end
    end
  end

  // PHASORS
  logic                   phasor_valid;
  cplx_coef_t [Lanes-1:0] phasor;
  lane_tag_t              phasor_tag;

  eu_omp_phasor #(
      .Cfg  (Cfg),
      .tag_t(lane_tag_t)
  ) u_phasor (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (issue),
      .group_i      (group_q),
      .delay_i      (delay),
      .base_i       (base_i),
      .upper_group_i(upper_group_i),
      .upper_base_i (upper_base_i),
      .step_log2_i  (step_log2_i),
      .phase_log2_i (phase_log2_i),
      .tag_i        (issue_tag),
      .valid_o      (phasor_valid),
      .phasor_o     (phasor),
      .tag_o        (phasor_tag)
  );

  // COEFFICIENTS
  // The correlation pass reads r as the phasors leave the generator, so the
  // word arrives together with them.
  logic                   coef_valid_q;
  cplx_coef_t [Lanes-1:0] coef_phasor_q;
  lane_tag_t              coef_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_valid_q <= 1'b0;
    end else begin
      coef_valid_q <= phasor_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    coef_phasor_q <= phasor;
    coef_tag_q    <= phasor_tag;
  end

  cplx_coef_t [Lanes-1:0] coef;
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      unique case (coef_tag_q.pass)
        PassGram: coef[lane] = '{re: CoefWidth'(1), im: '0};
        PassCorr: coef[lane] = r_rdata_i[lane*2*CoefWidth+:2*CoefWidth];
        default:  coef[lane] = gain_list_i[coef_tag_q.atom];
      endcase
    end
  end

  // PRODUCTS
  logic                          prod_valid_q;
  lane_tag_t                     prod_tag_q;
  logic signed [2*CoefWidth-1:0] prod_q       [Lanes][4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= coef_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    prod_tag_q <= coef_tag_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      prod_q[lane][0] <= coef[lane].re * coef_phasor_q[lane].re;
      prod_q[lane][1] <= coef[lane].im * coef_phasor_q[lane].im;
      prod_q[lane][2] <= coef[lane].re * coef_phasor_q[lane].im;
      prod_q[lane][3] <= coef[lane].im * coef_phasor_q[lane].re;
    end
  end

  // TERMS
  // Correlation terms drop 8 bits so that 2,048 of them stay inside the accumulator.
  logic      term_valid_q;
  lane_tag_t term_tag_q;
  acc_t      term_re_q    [Lanes];
  acc_t      term_im_q    [Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= prod_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    term_tag_q <= prod_tag_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [2*CoefWidth:0] sum_re;
      logic signed [2*CoefWidth:0] sum_im;
      logic                        in_range;
      sum_re   = (2 * CoefWidth + 1)'(prod_q[lane][0]) - (2 * CoefWidth + 1)'(prod_q[lane][1]);
      sum_im   = (2 * CoefWidth + 1)'(prod_q[lane][2]) + (2 * CoefWidth + 1)'(prod_q[lane][3]);
      in_range = (14'({prod_tag_q.group, 3'(lane)}) < count_i);
      if (!in_range) begin
        term_re_q[lane] <= '0;
        term_im_q[lane] <= '0;
      end else if (prod_tag_q.pass == PassCorr) begin
        term_re_q[lane] <= AccWidth'(sum_re >>> 8);
        term_im_q[lane] <= AccWidth'(sum_im >>> 8);
      end else begin
        term_re_q[lane] <= AccWidth'(sum_re);
        term_im_q[lane] <= AccWidth'(sum_im);
      end
    end
  end

  // ACCUMULATE
  logic      acc_valid_q;
  lane_tag_t acc_tag_q;
  acc_t      acc_re_q    [Lanes];
  acc_t      acc_im_q    [Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
    end else begin
      acc_valid_q <= term_valid_q && term_tag_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (term_valid_q) begin
      acc_tag_q <= term_tag_q;
      for (int lane = 0; lane < Lanes; lane++) begin
        acc_re_q[lane] <= term_tag_q.first ? term_re_q[lane] : acc_re_q[lane] + term_re_q[lane];
        acc_im_q[lane] <= term_tag_q.first ? term_im_q[lane] : acc_im_q[lane] + term_im_q[lane];
      end
    end
  end

  // LANE SUM
  logic      half_valid_q;
  lane_tag_t half_tag_q;
  sum_t      half_re_q     [2];
  sum_t      half_im_q     [2];
  logic      total_valid_q;
  lane_tag_t total_tag_q;
  sum_t      total_re_q;
  sum_t      total_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_valid_q  <= 1'b0;
      total_valid_q <= 1'b0;
    end else begin
      half_valid_q  <= acc_valid_q && !group_outer;
      total_valid_q <= half_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    half_tag_q  <= acc_tag_q;
    total_tag_q <= half_tag_q;
    for (int half = 0; half < 2; half++) begin
      half_re_q[half] <= SumWidth'(acc_re_q[4*half]) + SumWidth'(acc_re_q[4*half+1]) +
                         SumWidth'(acc_re_q[4*half+2]) + SumWidth'(acc_re_q[4*half+3]);
      half_im_q[half] <= SumWidth'(acc_im_q[4*half]) + SumWidth'(acc_im_q[4*half+1]) +
                         SumWidth'(acc_im_q[4*half+2]) + SumWidth'(acc_im_q[4*half+3]);
    end
    total_re_q <= half_re_q[0] + half_re_q[1];
    total_im_q <= half_im_q[0] + half_im_q[1];
  end

  // Phasors carry 1.0 at 2^16, and correlation terms lost 8 more bits.
  logic [9:0] sum_scale;
  assign sum_scale = (total_tag_q.pass == PassCorr) ? -10'sd8 : -10'sd16;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_we_o <= 1'b0;
    end else begin
      sum_we_o <= total_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_corr_o <= (total_tag_q.pass == PassCorr);
    sum_idx_o  <= total_tag_q.atom;
    sum_o.re   <= int_to_float(total_re_q, sum_scale);
    sum_o.im   <= int_to_float(total_im_q, sum_scale);
  end

  // RESIDUAL
  // A x is brought to the scale of y by a right shift, or a saturating left
  // shift when the gains are small.
  logic       resid_valid_q;
  logic [7:0] resid_group_q;
  acc_t       resid_re_q    [Lanes];
  acc_t       resid_im_q    [Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resid_valid_q <= 1'b0;
    end else begin
      resid_valid_q <= acc_valid_q && (acc_tag_q.pass == PassResid);
    end
  end

  always_ff @(posedge clk_i) begin
    resid_group_q <= acc_tag_q.group[7:0];
    for (int lane = 0; lane < Lanes; lane++) begin
      resid_re_q[lane] <= acc_re_q[lane];
      resid_im_q[lane] <= acc_im_q[lane];
    end
  end

  function automatic coef_t scale_down(input acc_t value, input logic signed [6:0] shift);
    logic signed [AccWidth+24:0] wide;
    logic signed [CoefWidth-1:0] limit;
    limit = {1'b0, {(CoefWidth - 1) {1'b1}}};
    if (shift > 0) begin
      wide = ((AccWidth + 25)'(value) + ((AccWidth + 25)'(1) <<< (shift - 1))) >>> shift;
    end else begin
      wide = (AccWidth + 25)'(value) <<< (-shift);
    end
    if (wide > (AccWidth + 25)'(limit)) return limit;
    if (wide < -(AccWidth + 25)'(limit)) return -limit;
    return coef_t'(wide);
  endfunction

  function automatic coef_t saturate(input logic signed [CoefWidth:0] value);
    logic signed [CoefWidth-1:0] limit;
    limit = {1'b0, {(CoefWidth - 1) {1'b1}}};
    if (value > (CoefWidth + 1)'(limit)) return limit;
    if (value < -(CoefWidth + 1)'(limit)) return -limit;
    return coef_t'(value);
  endfunction

  logic                   model_valid_q;
  logic       [      7:0] model_group_q;
  cplx_coef_t [Lanes-1:0] model_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_valid_q <= 1'b0;
    end else begin
      model_valid_q <= resid_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    model_group_q <= resid_group_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      model_q[lane].re <= scale_down(resid_re_q[lane], scale_i);
      model_q[lane].im <= scale_down(resid_im_q[lane], scale_i);
    end
  end

  // RAM ACCESS
  // Only one pass runs at a time, so the r read of the correlation and the y
  // read of the residual share the port.
  assign ram_re_o    = (phasor_valid && phasor_tag.pass == PassCorr) || model_valid_q;
  assign ram_raddr_o = model_valid_q ? model_group_q : phasor_tag.group[7:0];

  logic                   update_valid_q;
  logic       [      7:0] update_group_q;
  cplx_coef_t [Lanes-1:0] update_model_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= model_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    update_group_q <= model_group_q;
    update_model_q <= model_q;
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      cplx_coef_t observed;
      cplx_coef_t residual;
      observed = y_rdata_i[lane*2*CoefWidth+:2*CoefWidth];
      residual.re =
          saturate((CoefWidth + 1)'(observed.re) - (CoefWidth + 1)'(update_model_q[lane].re));
      residual.im =
          saturate((CoefWidth + 1)'(observed.im) - (CoefWidth + 1)'(update_model_q[lane].im));
      r_wdata_o[lane*2*CoefWidth+:2*CoefWidth] = residual;
    end
  end

  assign r_we_o    = update_valid_q;
  assign r_waddr_o = update_group_q;

  // FREQUENCY RESPONSE
  function automatic logic signed [15:0] round_bin(input acc_t value);
    acc_t rounded;
    rounded = (value + (AccWidth'(1) <<< (15 + GainGuardBits))) >>> (16 + GainGuardBits);
    if (rounded > AccWidth'(32767)) return 16'sd32767;
    if (rounded < -AccWidth'(32768)) return -16'sd32768;
    return 16'(rounded);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_o <= 1'b0;
    end else begin
      h_valid_o <= acc_valid_q && (acc_tag_q.pass == PassSynth);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      h_o[lane].re <= round_bin(acc_re_q[lane]);
      h_o[lane].im <= round_bin(acc_im_q[lane]);
    end
  end

  // OUTPUT CREDITS
  logic credit_take;
  assign credit_take = issue && (pass_q == PassSynth) && atom_end;

  // With one atom an H group could issue every cycle. Groups are held two
  // cycles apart, because the one-port H buffer needs every other cycle for
  // its reads and the W stream drains a group in two cycles anyway.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_taken_q <= 1'b0;
    end else begin
      credit_taken_q <= credit_take;
    end
  end

  // Credits are not reset at a start, because the writer may still be
  // returning them from the frequency response of the other channel.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 6'(Credits);
    end else begin
      credit_q <= credit_q - 6'(credit_take) + 6'(h_pop_i);
    end
  end

  // COMPLETION
  // Nothing stalls behind the issue point, so the pass is over a fixed time
  // after its last issue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      done_o     <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (issue && issue_last) begin
        inflight_q <= 6'(PipeDepth);
      end else if (inflight_q != '0) begin
        inflight_q <= inflight_q - 1'b1;
        if (inflight_q == 6'd1) done_o <= 1'b1;
      end
    end
  end

  assign busy_o = active_q || (inflight_q != '0);

  // ASSERTIONS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || (!busy_o))
  else $error("MAC pass started while busy");

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= 6'(Credits))
  else $error("frequency response credits out of range");

endmodule
