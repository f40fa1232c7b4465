// Pipelined rotation CORDIC, output = input * exp(+j 2 pi phase), for one or more lanes.
module eu_cordic #(
    parameter  int unsigned Lanes   = 1,
    parameter  int unsigned Width   = 18,
    parameter  int unsigned Stages  = Width + 2,
    parameter  type         tag_t   = logic,
    localparam int unsigned Latency = Stages + 3
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               valid_i,
    input  logic signed [Lanes-1:0][Width-1:0] x_i,
    input  logic signed [Lanes-1:0][Width-1:0] y_i,
    input  logic        [     31:0]            phase_i,  // cycles, unsigned 0.32
    input  tag_t                               tag_i,
    output logic                               valid_o,
    output logic signed [Lanes-1:0][Width-1:0] x_o,
    output logic signed [Lanes-1:0][Width-1:0] y_o,
    output tag_t                               tag_o
);

  // Guard bits below the input LSB, and two bits above it for the quadrant
  // negation and the CORDIC gain of 1.65 on a full-scale corner input.
  localparam int unsigned Guard = 4;
  localparam int unsigned InnerWidth = Width + 2 + Guard;
  localparam int unsigned GainFrac = Width + 1;
  localparam int unsigned ProdWidth = InnerWidth + GainFrac + 1;
  localparam int unsigned DropBits = GainFrac + Guard;

  typedef logic signed [InnerWidth-1:0] inner_t;
  typedef logic signed [31:0] angle_t;

  // CONSTANTS
  localparam real Pi = 3.14159265358979323846;

  function automatic angle_t step_angle(int unsigned step);
    return angle_t'($rtoi($atan(2.0 ** (-1.0 * step)) / (2.0 * Pi) * 4294967296.0 + 0.5));
  endfunction

  function automatic logic [GainFrac:0] inverse_gain();
    real gain;
    gain = 1.0;
    for (int unsigned step = 0; step < Stages; step++) begin
      gain = gain * $sqrt(1.0 + 2.0 ** (-2.0 * step));
    end
    return (GainFrac + 1)'($rtoi(2.0 ** GainFrac / gain + 0.5));
  endfunction

  localparam logic [GainFrac:0] InverseGain = inverse_gain();

  // ANGLE PATH
  // Every lane follows the rotation directions of the one angle path, so a lane of a
  // multi-lane instance equals a one-lane instance bit for bit.
  angle_t       z_q      [Stages+1];
  logic   [1:0] quadrant;

  assign quadrant = 2'((phase_i + 32'h2000_0000) >> 30);

  always_ff @(posedge clk_i) begin
    z_q[0] <= angle_t'(phase_i - {quadrant, 30'd0});
  end

  for (genvar step = 0; step < Stages; step++) begin : g_angle
    localparam angle_t Angle = step_angle(step);

    always_ff @(posedge clk_i) begin
      z_q[step+1] <= (z_q[step] >= 0) ? z_q[step] - Angle : z_q[step] + Angle;
    end
  end

  // ROUND AND SATURATE
  function automatic logic signed [Width-1:0] round_sat(logic signed [ProdWidth-1:0] value);
    logic signed [ProdWidth-1:0] rounded;
    rounded = (value + (ProdWidth'(1) <<< (DropBits - 1))) >>> DropBits;
    if (rounded > ProdWidth'(2 ** (Width - 1) - 1)) begin
      return {1'b0, {(Width - 1) {1'b1}}};
    end else if (rounded < -ProdWidth'(2 ** (Width - 1))) begin
      return {1'b1, {(Width - 1) {1'b0}}};
    end
    return rounded[Width-1:0];
  endfunction

  // LANES
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    inner_t                      x_q      [Stages+1];
    inner_t                      y_q      [Stages+1];
    inner_t                      x_wide;
    inner_t                      y_wide;
    logic signed [ProdWidth-1:0] x_prod_q;
    logic signed [ProdWidth-1:0] y_prod_q;

    assign x_wide = inner_t'($signed(x_i[lane])) <<< Guard;
    assign y_wide = inner_t'($signed(y_i[lane])) <<< Guard;

    // Quadrant pre-rotation
    // The nearest multiple of a quarter cycle is taken out exactly, which leaves a residual
    // within +-1/8 cycle for the micro-rotations.
    always_ff @(posedge clk_i) begin
      case (quadrant)
        2'd0: begin
          x_q[0] <= x_wide;
          y_q[0] <= y_wide;
        end
        2'd1: begin
          x_q[0] <= -y_wide;
          y_q[0] <= x_wide;
        end
        2'd2: begin
          x_q[0] <= -x_wide;
          y_q[0] <= -y_wide;
        end
        default: begin
          x_q[0] <= y_wide;
          y_q[0] <= -x_wide;
        end
      endcase
    end

    // Micro-rotations
    for (genvar step = 0; step < Stages; step++) begin : g_step
      always_ff @(posedge clk_i) begin
        if (z_q[step] >= 0) begin
          x_q[step+1] <= x_q[step] - (y_q[step] >>> step);
          y_q[step+1] <= y_q[step] + (x_q[step] >>> step);
        end else begin
          x_q[step+1] <= x_q[step] + (y_q[step] >>> step);
          y_q[step+1] <= y_q[step] - (x_q[step] >>> step);
        end
      end
    end

    // Gain removal
    always_ff @(posedge clk_i) begin
      x_prod_q  <= ProdWidth'(x_q[Stages]) * ProdWidth'($signed({1'b0, InverseGain}));
      y_prod_q  <= ProdWidth'(y_q[Stages]) * ProdWidth'($signed({1'b0, InverseGain}));
      x_o[lane] <= round_sat(x_prod_q);
      y_o[lane] <= round_sat(y_prod_q);
    end
  end

  // VALID AND TAG
  eu_valid_pipe #(
      .Latency(Latency),
      .tag_t  (tag_t)
  ) u_valid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .tag_i  (tag_i),
      .valid_o(valid_o),
      .tag_o  (tag_o)
  );

endmodule
