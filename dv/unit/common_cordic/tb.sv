// CORDIC rotation against real arithmetic on random vectors.
module cordic_harness #(
    parameter int unsigned Lanes  = 1,
    parameter int unsigned Width  = 18,
    parameter int unsigned Stages = Width + 2,
    parameter real         Bound  = 1.5,        // largest error, output LSBs
    parameter int unsigned Count  = 20000
) (
    input logic clk,
    input logic rst_n
);

  typedef struct packed {logic [15:0] index;} tag_t;

  typedef struct {
    real re[Lanes];
    real im[Lanes];
    bit  saturates[Lanes];
  } expect_t;

  localparam real Pi = 3.14159265358979323846;
  localparam real FullScale = 2.0 ** (Width - 1);

  logic                               valid = 1'b0;
  logic signed [Lanes-1:0][Width-1:0] x = '0;
  logic signed [Lanes-1:0][Width-1:0] y = '0;
  logic        [     31:0]            phase = '0;
  tag_t                               tag = '0;
  logic                               out_valid;
  logic signed [Lanes-1:0][Width-1:0] x_out;
  logic signed [Lanes-1:0][Width-1:0] y_out;
  tag_t                               tag_out;
  expect_t                            model         [$];
  real                                worst = 0.0;
  real                                sum_sq = 0.0;
  int                                 errors = 0;
  int                                 checked = 0;
  int                                 sent = 0;
  int                                 saturated = 0;

  eu_cordic #(
      .Lanes (Lanes),
      .Width (Width),
      .Stages(Stages),
      .tag_t (tag_t)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .x_i    (x),
      .y_i    (y),
      .phase_i(phase),
      .tag_i  (tag),
      .valid_o(out_valid),
      .x_o    (x_out),
      .y_o    (y_out),
      .tag_o  (tag_out)
  );

  function automatic int signed random_coordinate();
    int signed limit;
    limit = (1 << (Width - 1)) - 1;
    case ($urandom_range(
        9
    ))
      0: return limit;
      1: return -limit - 1;
      2: return $signed($urandom_range(16)) - 8;
      default: return $signed($urandom_range(2 * limit + 1)) - limit - 1;
    endcase
  endfunction

  function automatic logic [31:0] random_phase();
    case ($urandom_range(
        9
    ))
      0:       return {$urandom_range(3), 30'd0};  // exact quarter turns
      1:       return {$urandom_range(7), 29'd0} + $urandom_range(8) - 4;  // near octants
      default: return $urandom;
    endcase
  endfunction

  // STIMULUS
  always @(negedge clk) begin
    if (rst_n && sent < Count && $urandom_range(9) != 0) begin
      valid <= 1'b1;
      for (int lane = 0; lane < Lanes; lane++) begin
        x[lane] <= Width'(random_coordinate());
        y[lane] <= Width'(random_coordinate());
      end
      phase <= random_phase();
      tag   <= tag_t'(sent);
      sent++;
    end else begin
      valid <= 1'b0;
    end
  end

  // MODEL
  always @(posedge clk) begin
    if (rst_n && valid) begin
      expect_t entry;
      real     angle;
      angle = 2.0 * Pi * real'(phase) / 4294967296.0;
      for (int lane = 0; lane < Lanes; lane++) begin
        real x_in;
        real y_in;
        x_in = real'($signed(x[lane]));
        y_in = real'($signed(y[lane]));
        entry.re[lane] = x_in * $cos(angle) - y_in * $sin(angle);
        entry.im[lane] = x_in * $sin(angle) + y_in * $cos(angle);
        entry.saturates[lane] = (entry.re[lane] > FullScale - 1.0 || entry.re[lane] < -FullScale
                                 || entry.im[lane] > FullScale - 1.0
                                 || entry.im[lane] < -FullScale);
      end
      model.push_back(entry);
    end
  end

  function automatic real clip(real value);
    if (value > FullScale - 1.0) return FullScale - 1.0;
    if (value < -FullScale) return -FullScale;
    return value;
  endfunction

  // CHECK
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      expect_t entry;
      real     error_re;
      real     error_im;
      real     expected_re;
      real     expected_im;
      entry = model.pop_front();
      for (int lane = 0; lane < Lanes; lane++) begin
        // Saturation clips each rail to the output range.
        expected_re = clip(entry.re[lane]);
        expected_im = clip(entry.im[lane]);
        error_re = real'($signed(x_out[lane])) - expected_re;
        error_im = real'($signed(y_out[lane])) - expected_im;
        if (entry.saturates[lane]) saturated++;
        if (error_re < 0) error_re = -error_re;
        if (error_im < 0) error_im = -error_im;
        if (error_re > worst) worst = error_re;
        if (error_im > worst) worst = error_im;
        sum_sq += error_re * error_re + error_im * error_im;
        if (error_re > Bound || error_im > Bound || tag_out.index != 16'(checked)) begin
          $error("W%0d lane %0d: out (%0d, %0d), expected (%f, %f), tag %0d of %0d", Width, lane,
                 $signed(x_out[lane]), $signed(y_out[lane]), entry.re[lane], entry.im[lane],
                 tag_out.index, checked);
          errors++;
        end
      end
      checked++;
    end
  end

endmodule

module tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   seed = 1;

  always #5 clk = !clk;

  cordic_harness #(
      .Width(18),
      .Bound(1.5)
  ) u_default (
      .*
  );
  cordic_harness #(
      .Width(12),
      .Bound(1.5)
  ) u_narrow (
      .*
  );
  cordic_harness #(
      .Lanes(4),
      .Width(16),
      .Bound(1.5)
  ) u_lanes (
      .*
  );

  eu_tb_watchdog #(.DefaultLimit(80_000)) u_watchdog (.clk_i(clk));

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (u_default.sent == u_default.Count && u_narrow.sent == u_narrow.Count
          && u_lanes.sent == u_lanes.Count);
    repeat (40) @(posedge clk);
    $display("W18: %0d checked, %0d saturated, worst error %f LSB, rms %f LSB", u_default.checked,
             u_default.saturated, u_default.worst,
             $sqrt(u_default.sum_sq / (2.0 * u_default.checked)));
    $display("W12: %0d checked, %0d saturated, worst error %f LSB, rms %f LSB", u_narrow.checked,
             u_narrow.saturated, u_narrow.worst, $sqrt(u_narrow.sum_sq / (2.0 * u_narrow.checked)));
    $display("W16 x4: %0d checked, %0d saturated, worst error %f LSB, rms %f LSB", u_lanes.checked,
             u_lanes.saturated, u_lanes.worst, $sqrt(u_lanes.sum_sq / (8.0 * u_lanes.checked)));
    if (u_default.errors + u_narrow.errors + u_lanes.errors == 0
        && u_default.checked == u_default.Count && u_narrow.checked == u_narrow.Count
        && u_lanes.checked == u_lanes.Count && u_default.model.size() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
