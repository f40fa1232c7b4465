// Eight twiddle phasors a cycle for the MAC lanes.
module eu_omp_phasor #(
    parameter eu_pkg::eu_cfg_t Cfg   = eu_pkg::EuCfgDefault,
    parameter type             tag_t = logic
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                valid_i,
    input  logic                   [                       9:0] group_i,
    input  logic                   [eu_omp_pkg::PhaseWidth-1:0] delay_i,
    input  logic                   [eu_omp_pkg::PhaseWidth-1:0] base_i,
    input  logic                   [                       9:0] upper_group_i,
    input  logic                   [eu_omp_pkg::PhaseWidth-1:0] upper_base_i,
    input  logic                   [                       3:0] step_log2_i,
    input  logic                   [                       3:0] phase_log2_i,
    input  tag_t                                                tag_i,
    output logic                                                valid_o,
    output eu_omp_pkg::cplx_coef_t [     eu_omp_pkg::Lanes-1:0] phasor_o,
    output tag_t                                                tag_o
);

  import eu_omp_pkg::*;

  typedef logic [PhaseWidth-1:0] phase_t;

  localparam int unsigned Latency = 25;  // eu_omp_mac's PhasorLatency
  localparam int unsigned SeedLane = 3;
  localparam int unsigned Rotations = 24;
  localparam int unsigned PerStage = 4;
  localparam int unsigned Stages = Rotations / PerStage;
  localparam int unsigned InnerFrac = 25;
  localparam int unsigned InnerWidth = InnerFrac + 2;
  localparam int unsigned StepFrac = 21;
  localparam int unsigned StepWidth = StepFrac + 2;
  localparam int unsigned OutFrac = 16;
  localparam int unsigned Pad = Latency - 2 - 1 - Stages - 3;

  typedef logic signed [InnerWidth-1:0] inner_t;
  typedef logic signed [31:0] angle_t;
  typedef logic signed [StepWidth-1:0] step_part_t;
  typedef logic signed [StepWidth:0] step_sum_t;
  typedef logic signed [2*StepWidth:0] wide_t;

  typedef struct packed {
    inner_t x;
    inner_t y;
    angle_t z;
  } vector_t;

  typedef struct packed {
    step_part_t re;
    step_part_t im;
  } step_t;

  typedef struct packed {
    wide_t re;
    wide_t im;
  } wide_cplx_t;

  typedef struct packed {
    cplx_coef_t up;    // times b
    cplx_coef_t down;  // times conj(b)
  } lane_pair_t;

  // CONSTANTS
  localparam real Pi = 3.14159265358979323846;

  function automatic logic [Rotations-1:0][31:0] rotation_angles();
    logic [Rotations-1:0][31:0] angles;
    for (int unsigned step = 0; step < Rotations; step++) begin
      angles[step] = 32'($rtoi($atan(2.0 ** (-1.0 * step)) / (2.0 * Pi) * 4294967296.0 + 0.5));
    end
    return angles;
  endfunction

  // The rotations start from 1/K instead of 1.0, so no gain multiply follows them.
  function automatic inner_t start_length();
    real gain;
    gain = 1.0;
    for (int unsigned step = 0; step < Rotations; step++) begin
      gain = gain * $sqrt(1.0 + 2.0 ** (-2.0 * step));
    end
    return inner_t'($rtoi(2.0 ** InnerFrac / gain + 0.5));
  endfunction

  localparam logic [Rotations-1:0][31:0] Angles = rotation_angles();
  localparam inner_t StartLength = start_length();

  // ARITHMETIC
  function automatic step_part_t round_inner(inner_t value);
    localparam int unsigned Shift = InnerFrac - StepFrac;
    return step_part_t'((value + inner_t'(1 << (Shift - 1))) >>> Shift);
  endfunction

  function automatic wide_t round_wide(wide_t value, int unsigned shift);
    return (value + (wide_t'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic wide_cplx_t multiply(step_t a, step_t b);
    wide_cplx_t result;
    result.re = wide_t'(a.re) * wide_t'(b.re) - wide_t'(a.im) * wide_t'(b.im);
    result.im = wide_t'(a.re) * wide_t'(b.im) + wide_t'(a.im) * wide_t'(b.re);
    return result;
  endfunction

  function automatic step_t round_step(wide_cplx_t product);
    step_t result;
    result.re = step_part_t'(round_wide(product.re, StepFrac));
    result.im = step_part_t'(round_wide(product.im, StepFrac));
    return result;
  endfunction

  function automatic cplx_coef_t round_product(wide_cplx_t product);
    cplx_coef_t result;
    result.re = coef_t'(round_wide(product.re, 2 * StepFrac - OutFrac));
    result.im = coef_t'(round_wide(product.im, 2 * StepFrac - OutFrac));
    return result;
  endfunction

  // A square takes two products, re^2 - im^2 being (re + im) (re - im).
  function automatic step_t square_step(step_t a);
    step_sum_t  sum;
    step_sum_t  difference;
    wide_cplx_t product;
    sum        = step_sum_t'(a.re) + step_sum_t'(a.im);
    difference = step_sum_t'(a.re) - step_sum_t'(a.im);
    product.re = wide_t'(sum) * wide_t'(difference);
    product.im = (wide_t'(a.re) * wide_t'(a.im)) <<< 1;
    return round_step(product);
  endfunction

  // a b and a conj(b) are sums of the same four products, so a lane pair
  // l = 3 + m and l = 3 - m takes four multipliers.
  function automatic lane_pair_t multiply_pair(step_t a, step_t b);
    wide_t      rr;
    wide_t      ii;
    wide_t      ri;
    wide_t      ir;
    wide_cplx_t up;
    wide_cplx_t down;
    lane_pair_t result;
    rr = wide_t'(a.re) * wide_t'(b.re);
    ii = wide_t'(a.im) * wide_t'(b.im);
    ri = wide_t'(a.re) * wide_t'(b.im);
    ir = wide_t'(a.im) * wide_t'(b.re);
    up.re = rr - ii;
    up.im = ri + ir;
    down.re = rr + ii;
    down.im = ir - ri;
    result.up = round_product(up);
    result.down = round_product(down);
    return result;
  endfunction

  function automatic cplx_coef_t round_lane(step_t value);
    localparam int unsigned Shift = StepFrac - OutFrac;
    cplx_coef_t result;
    result.re = coef_t'((value.re + step_part_t'(1 << (Shift - 1))) >>> Shift);
    result.im = coef_t'((value.im + step_part_t'(1 << (Shift - 1))) >>> Shift);
    return result;
  endfunction

  // VALID AND TAG
  logic [Latency-1:0] valid_q;
  tag_t               tag_q   [Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_i;
    for (int stage = 1; stage < Latency; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign tag_o   = tag_q[Latency-1];

  // PILOT INDEX
  // Only the seed lane's index is formed. The other lanes differ from it by whole lane steps.
  phase_t index_q;
  phase_t lane_step_q;
  phase_t delay_q;
  logic [3:0] phase_log2_q;

  phase_t group_base;
  assign group_base = (group_i >= upper_group_i) ? upper_base_i : base_i;

  always_ff @(posedge clk_i) begin
    index_q      <= group_base + (phase_t'({group_i, 3'(SeedLane)}) << step_log2_i);
    lane_step_q  <= delay_i << step_log2_i;
    delay_q      <= delay_i;
    phase_log2_q <= phase_log2_i;
  end

  // PHASE
  phase_t seed_phase_q[Pad+1];
  phase_t step_phase_q[Pad+1];
  logic [3:0] phase_log2_pipe_q[Pad+1];

  always_ff @(posedge clk_i) begin
    seed_phase_q[0]      <= phase_t'(index_q * delay_q);
    step_phase_q[0]      <= lane_step_q;
    phase_log2_pipe_q[0] <= phase_log2_q;
    for (int stage = 1; stage <= Pad; stage++) begin
      seed_phase_q[stage]      <= seed_phase_q[stage-1];
      step_phase_q[stage]      <= step_phase_q[stage-1];
      phase_log2_pipe_q[stage] <= phase_log2_pipe_q[stage-1];
    end
  end

  // ROTATIONS
  // Rotator 0 gives the seed lane's phasor and rotator 1 the phasor of one lane step.
  logic [1:0][31:0] phase;
  assign phase[0] = {seed_phase_q[Pad], 17'd0} << (PhaseWidth - 32'(phase_log2_pipe_q[Pad]));
  assign phase[1] = {step_phase_q[Pad], 17'd0} << (PhaseWidth - 32'(phase_log2_pipe_q[Pad]));

  vector_t vector_q [2] [Stages+1];
  step_t   rotated_q[2];

  for (genvar unit = 0; unit < 2; unit++) begin : g_rotator
    logic [1:0] quadrant;
    angle_t residual;
    assign quadrant = 2'((phase[unit] + 32'h2000_0000) >> 30);
    assign residual = angle_t'(phase[unit] - {quadrant, 30'd0});

    always_ff @(posedge clk_i) begin
      unique case (quadrant)
        2'd0: vector_q[unit][0] <= '{x: StartLength, y: '0, z: residual};
        2'd1: vector_q[unit][0] <= '{x: '0, y: StartLength, z: residual};
        2'd2: vector_q[unit][0] <= '{x: -StartLength, y: '0, z: residual};
        default: vector_q[unit][0] <= '{x: '0, y: -StartLength, z: residual};
      endcase
    end

    // Each stage chains PerStage micro-rotations between its registers.
    for (genvar step = 0; step < Rotations; step++) begin : g_step
      localparam angle_t Angle = angle_t'(Angles[step]);
      vector_t from;
      vector_t to;

      if (step % PerStage == 0) begin : g_from_register
        assign from = vector_q[unit][step/PerStage];
      end else begin : g_from_chain
        assign from = g_step[step-1].to;
      end

      always_comb begin
        to = from;
        if (!from.z[31]) begin
          to.x = from.x - (from.y >>> step);
          to.y = from.y + (from.x >>> step);
          to.z = from.z - Angle;
        end else begin
          to.x = from.x + (from.y >>> step);
          to.y = from.y - (from.x >>> step);
          to.z = from.z + Angle;
        end
      end

      if (step % PerStage == PerStage - 1) begin : g_register
        always_ff @(posedge clk_i) begin
          vector_q[unit][(step+1)/PerStage] <= to;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      rotated_q[unit] <= '{
          re: round_inner(g_step[Rotations-1].to.x),
          im: round_inner(g_step[Rotations-1].to.y)
      };
    end
  end

  // LANE PRODUCTS
  // Lane l is the seed times the step phasor to the power l - 3, with the conjugate standing for a
  // negative power. The fourth power carries the step rotator's error four times, which sets the
  // fraction bits of the rotators and the powers.
  step_t      seed;
  step_t      step;
  step_t      seed_q        [  2];
  step_t      step_q;
  step_t      step_square_q;
  step_t      step_cube_q;
  step_t      step_fourth_q;
  cplx_coef_t level_one_q   [2:4];
  cplx_coef_t level_two_q   [1:5];
  lane_pair_t pair_one;
  lane_pair_t pair_two;
  lane_pair_t pair_three;

  assign seed = rotated_q[0];
  assign step = rotated_q[1];
  assign pair_one = multiply_pair(seed, step);
  assign pair_two = multiply_pair(seed_q[0], step_square_q);
  assign pair_three = multiply_pair(seed_q[1], step_cube_q);

  always_ff @(posedge clk_i) begin
    seed_q[0]      <= seed;
    step_q         <= step;
    step_square_q  <= square_step(step);
    level_one_q[2] <= pair_one.down;
    level_one_q[3] <= round_lane(seed);
    level_one_q[4] <= pair_one.up;
  end

  always_ff @(posedge clk_i) begin
    seed_q[1]      <= seed_q[0];
    step_cube_q    <= round_step(multiply(step_square_q, step_q));
    step_fourth_q  <= square_step(step_square_q);
    level_two_q[1] <= pair_two.down;
    level_two_q[5] <= pair_two.up;
    for (int lane = 2; lane <= 4; lane++) begin
      level_two_q[lane] <= level_one_q[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    phasor_o[0] <= pair_three.down;
    phasor_o[6] <= pair_three.up;
    phasor_o[7] <= round_product(multiply(seed_q[1], step_fourth_q));
    for (int lane = 1; lane <= 5; lane++) begin
      phasor_o[lane] <= level_two_q[lane];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam longint Unity = longint'(1) << OutFrac;
  localparam longint Unity2 = Unity * Unity;
  localparam longint StepUnity2 = (longint'(1) << StepFrac) * (longint'(1) << StepFrac);

  int unsigned inflight_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 0;
    end else begin
      inflight_q <= inflight_q + 32'(valid_i) - 32'(valid_o);
    end
  end

  a_step_within_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i || (step_log2_i <= phase_log2_i))
  else $error("pilot step 2^%0d past the phase width %0d", step_log2_i, phase_log2_i);

  a_no_stray_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o || (inflight_q != 0))
  else $error("phasor group without a request");

  // Neighbouring lanes must differ by the group's own lane step.
  step_t step_out_q[2];
  always_ff @(posedge clk_i) begin
    step_out_q[0] <= step_q;
    step_out_q[1] <= step_out_q[0];
  end

  for (genvar lane = 0; lane < Lanes - 1; lane++) begin : g_assert_step
    longint expect_re;
    longint expect_im;
    longint miss;
    assign expect_re = (longint'(phasor_o[lane].re) * longint'(step_out_q[1].re) -
                        longint'(phasor_o[lane].im) * longint'(step_out_q[1].im)) >>> StepFrac;
    assign expect_im = (longint'(phasor_o[lane].re) * longint'(step_out_q[1].im) +
                        longint'(phasor_o[lane].im) * longint'(step_out_q[1].re)) >>> StepFrac;
    assign miss = (longint'(phasor_o[lane+1].re) - expect_re) ** 2 +
        (longint'(phasor_o[lane+1].im) - expect_im) ** 2;

    a_lane_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o || (miss <= 9))
    else $error("lane %0d is not lane %0d turned by the lane step", lane + 1, lane);
  end

  // Every rotator must leave no more than its last micro-rotation angle unresolved. The angle
  // constants are rounded, which allows one count per rotation beyond it.
  localparam angle_t ResidualLimit = angle_t'(Angles[Rotations-1]) + angle_t'(Rotations);

  for (genvar unit = 0; unit < 2; unit++) begin : g_assert_rotator
    angle_t residual;
    assign residual = vector_q[unit][Stages].z;

    a_rotation_converged :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_q[Latency-4] || (residual <= ResidualLimit && residual >= -ResidualLimit))
    else $error("rotator %0d left residual angle %0d", unit, residual);
  end

  // The fourth power carries the largest share of the step phasor's error.
  longint fourth_magnitude;
  assign fourth_magnitude = longint'(step_fourth_q.re) * longint'(step_fourth_q.re) +
      longint'(step_fourth_q.im) * longint'(step_fourth_q.im);

  a_step_unit_magnitude :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_q[Latency-2] || (fourth_magnitude > StepUnity2 - StepUnity2 / 16384 &&
                            fourth_magnitude < StepUnity2 + StepUnity2 / 16384))
  else $error("fourth power of the lane step off unity");

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_assert
    longint magnitude;
    assign magnitude = longint'(phasor_o[lane].re) * longint'(phasor_o[lane].re) +
        longint'(phasor_o[lane].im) * longint'(phasor_o[lane].im);

    a_unit_magnitude :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_o || (magnitude > Unity2 - Unity2 / 256 && magnitude < Unity2 + Unity2 / 256))
    else $error("lane %0d phasor magnitude off unity", lane);
  end
`endif

endmodule
