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

  localparam logic signed [CoefWidth-1:0] Unity = CoefWidth'(1 << 16);

  // PILOT INDEX
  logic index_valid_q;
  phase_t index_q[Lanes];
  phase_t delay_q;
  logic [3:0] phase_log2_q;
  tag_t index_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_valid_q <= 1'b0;
    end else begin
      index_valid_q <= valid_i;
    end
  end

  // Base of the group
  phase_t group_base;
  assign group_base = (group_i >= upper_group_i) ? upper_base_i : base_i;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      index_q[lane] <= group_base + (phase_t'({group_i, 3'(lane)}) << step_log2_i);
    end
    delay_q      <= delay_i;
    phase_log2_q <= phase_log2_i;
    index_tag_q  <= tag_i;
  end

  // PHASE
  logic phase_valid_q;
  phase_t product_q[Lanes];
  logic [3:0] product_log2_q;
  tag_t phase_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_valid_q <= 1'b0;
    end else begin
      phase_valid_q <= index_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      product_q[lane] <= phase_t'(index_q[lane] * delay_q);
    end
    product_log2_q <= phase_log2_q;
    phase_tag_q    <= index_tag_q;
  end

  // ROTATION
  // Lane 0 carries the valid and the tag for all eight.
  logic [31:0] phase[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_phase
    assign phase[lane] = {product_q[lane], 17'd0} << (PhaseWidth - 32'(product_log2_q));
  end

  eu_cordic #(
      .Width(CoefWidth),
      .tag_t(tag_t)
  ) u_cordic_lead (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(phase_valid_q),
      .x_i    (Unity),
      .y_i    ('0),
      .phase_i(phase[0]),
      .tag_i  (phase_tag_q),
      .valid_o(valid_o),
      .x_o    (phasor_o[0].re),
      .y_o    (phasor_o[0].im),
      .tag_o  (tag_o)
  );

  for (genvar lane = 1; lane < Lanes; lane++) begin : g_lane
    eu_cordic #(
        .Width(CoefWidth),
        .tag_t(logic)
    ) u_cordic (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(phase_valid_q),
        .x_i    (Unity),
        .y_i    ('0),
        .phase_i(phase[lane]),
        .tag_i  (1'b0),
        .valid_o(),
        .x_o    (phasor_o[lane].re),
        .y_o    (phasor_o[lane].im),
        .tag_o  ()
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam longint Unity2 = longint'(Unity) * longint'(Unity);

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
