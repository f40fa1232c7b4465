// Twiddle factors for three butterfly outputs from one octant table.
module eu_fft_twiddle #(
    parameter int unsigned Lanes = 3
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              valid_i,
    input  logic            [Lanes-1:0][12:0] exp_i,      // angle in 2^-13 turns
    input  logic                              inverse_i,
    output eu_pkg::cplx18_t [Lanes-1:0]       twiddle_o
);

  localparam int unsigned OctantLog2 = 10;
  localparam int unsigned TableWidth = 17;

  logic                             valid_q;
  logic                             valid_qq;
  logic [Lanes-1:0][           2:0] octant_q;
  logic [Lanes-1:0][           2:0] octant_qq;
  logic [Lanes-1:0][          10:0] index_q;
  logic                             inverse_q;
  logic                             inverse_qq;
  logic [Lanes-1:0][TableWidth-1:0] cos_table;
  logic [Lanes-1:0][TableWidth-1:0] sin_table;

  // FOLD INTO THE FIRST OCTANT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      valid_qq <= 1'b0;
    end else begin
      valid_q  <= valid_i;
      valid_qq <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      inverse_q <= inverse_i;
      for (int lane = 0; lane < Lanes; lane++) begin
        octant_q[lane] <= exp_i[lane][12:OctantLog2];
        if (exp_i[lane][OctantLog2]) begin
          index_q[lane] <= 11'd1024 - 11'(exp_i[lane][OctantLog2-1:0]);
        end else begin
          index_q[lane] <= 11'(exp_i[lane][OctantLog2-1:0]);
        end
      end
    end
    if (valid_q) begin
      inverse_qq <= inverse_q;
      octant_qq  <= octant_q;
    end
  end

  // TABLE
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_rom
    eu_fft_twiddle_rom u_rom (
        .clk_i (clk_i),
        .en_i  (valid_q),
        .addr_i(index_q[lane]),
        .cos_o (cos_table[lane]),
        .sin_o (sin_table[lane])
    );
  end

  // UNFOLD AND CONJUGATE
  // The forward twiddle is cos - j sin, the inverse one cos + j sin.
  logic signed [Lanes-1:0][17:0] cos_full;
  logic signed [Lanes-1:0][17:0] sin_full;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [17:0] cos_pos;
      logic signed [17:0] sin_pos;
      cos_pos = 18'(cos_table[lane]);
      sin_pos = 18'(sin_table[lane]);
      unique case (octant_qq[lane])
        3'd0: begin
          cos_full[lane] = cos_pos;
          sin_full[lane] = sin_pos;
        end
        3'd1: begin
          cos_full[lane] = sin_pos;
          sin_full[lane] = cos_pos;
        end
        3'd2: begin
          cos_full[lane] = -sin_pos;
          sin_full[lane] = cos_pos;
        end
        3'd3: begin
          cos_full[lane] = -cos_pos;
          sin_full[lane] = sin_pos;
        end
        3'd4: begin
          cos_full[lane] = -cos_pos;
          sin_full[lane] = -sin_pos;
        end
        3'd5: begin
          cos_full[lane] = -sin_pos;
          sin_full[lane] = -cos_pos;
        end
        3'd6: begin
          cos_full[lane] = sin_pos;
          sin_full[lane] = -cos_pos;
        end
        default: begin
          cos_full[lane] = cos_pos;
          sin_full[lane] = -sin_pos;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_qq) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        twiddle_o[lane].re <= cos_full[lane];
        twiddle_o[lane].im <= inverse_qq ? sin_full[lane] : -sin_full[lane];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned Latency = 3;
  localparam longint MagnitudeSquared = 64'd1 << 32;  // 1.0 at 2^16 scale
  localparam longint MagnitudeSlack = 64'd1 << 17;  // table rounding of half an LSB

  // Quadrant signs of cos and of the forward sin, so the check shares no code with the fold.
  function automatic bit signs_match(logic [12:0] angle, logic inverse, eu_pkg::cplx18_t value);
    logic signed [17:0] forward_im;
    forward_im = inverse ? -value.im : value.im;
    if (angle <= 13'd2048 || angle >= 13'd6144) begin
      if (value.re < 0) return 1'b0;
    end
    if (angle >= 13'd2048 && angle <= 13'd6144) begin
      if (value.re > 0) return 1'b0;
    end
    if (angle <= 13'd4096 && forward_im > 0) return 1'b0;
    if (angle >= 13'd4096 && forward_im < 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit on_circle(eu_pkg::cplx18_t value);
    longint square;
    square = longint'(value.re) * longint'(value.re) + longint'(value.im) * longint'(value.im);
    return (square >= MagnitudeSquared - MagnitudeSlack)
        && (square <= MagnitudeSquared + MagnitudeSlack);
  endfunction

  logic [Latency-1:0][Lanes-1:0][12:0] exp_history_q;
  logic [Latency-1:0]                  inverse_history_q;
  logic [  Lanes-1:0][     12:0]       exp_at_output;
  logic                                inverse_at_output;

  // Angles follow the valid pipeline, so the last stage holds those of the current output.
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      exp_history_q[0]     <= exp_i;
      inverse_history_q[0] <= inverse_i;
    end
    if (valid_q) begin
      exp_history_q[1]     <= exp_history_q[0];
      inverse_history_q[1] <= inverse_history_q[0];
    end
    if (valid_qq) begin
      exp_history_q[2]     <= exp_history_q[1];
      inverse_history_q[2] <= inverse_history_q[1];
    end
  end

  assign exp_at_output     = exp_history_q[Latency-1];
  assign inverse_at_output = inverse_history_q[Latency-1];

  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i))
  else $error("eu_fft_twiddle valid is X");
  angle_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {exp_i, inverse_i}
  ))
  else $error("eu_fft_twiddle angle is X");

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_checks
    index_in_octant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> index_q[lane] <= 11'd1024)
    else $error("eu_fft_twiddle lane %0d index past the octant", lane);
    unit_magnitude :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_qq |=> on_circle(twiddle_o[lane]))
    else $error("eu_fft_twiddle lane %0d off the unit circle", lane);
    quadrant_signs :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_qq |=> signs_match(
        exp_at_output[lane], inverse_at_output, twiddle_o[lane]
    ))
    else $error("eu_fft_twiddle lane %0d in the wrong quadrant", lane);
  end
`endif

endmodule
