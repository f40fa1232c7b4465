// OMP phasor generator against double-precision rotation on random pilot groups.
module tb;

  import eu_omp_pkg::*;

  typedef struct packed {logic [15:0] index;} tag_t;

  typedef struct {real angle[Lanes];} expect_t;

  localparam real Pi = 3.14159265358979323846;
  localparam real Unity = 65536.0;
  localparam real WorstLimit = 1.0;  // LSB, complex error
  localparam real RmsLimit = 0.44;  // LSB, complex error
  localparam int unsigned Latency = 25;
  localparam int unsigned Count = 40000;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  int                           seed = 1;

  logic                         valid = 1'b0;
  logic        [           9:0] group = '0;
  logic        [PhaseWidth-1:0] delay = '0;
  logic        [PhaseWidth-1:0] base = '0;
  logic        [           9:0] upper_group = '0;
  logic        [PhaseWidth-1:0] upper_base = '0;
  logic        [           3:0] step_log2 = '0;
  logic        [           3:0] phase_log2 = 4'd15;
  tag_t                         tag = '0;
  logic                         out_valid;
  cplx_coef_t  [     Lanes-1:0] phasor;
  tag_t                         out_tag;

  expect_t                      model              [$];
  int unsigned                  issued_at          [$];
  int unsigned                  cycle = 0;
  int                           sent = 0;
  int                           checked = 0;
  int                           errors = 0;
  real                          worst = 0.0;
  real                          sum_sq = 0.0;

  always #5 clk = !clk;

  eu_omp_phasor #(
      .tag_t(tag_t)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .valid_i      (valid),
      .group_i      (group),
      .delay_i      (delay),
      .base_i       (base),
      .upper_group_i(upper_group),
      .upper_base_i (upper_base),
      .step_log2_i  (step_log2),
      .phase_log2_i (phase_log2),
      .tag_i        (tag),
      .valid_o      (out_valid),
      .phasor_o     (phasor),
      .tag_o        (out_tag)
  );

  eu_tb_watchdog #(.DefaultLimit(200_000)) u_watchdog (.clk_i(clk));

  always @(posedge clk) cycle++;

  // STIMULUS
  // A run of groups keeps its delay and phase width, as a Gram pass does, and single groups
  // change them every cycle, as the residual and H passes do.
  int run_left = 0;

  always @(negedge clk) begin
    if (rst_n && sent < Count && $urandom_range(7) != 0) begin
      if (run_left == 0 || $urandom_range(1) == 0) begin
        phase_log2  <= 4'($urandom_range(15, 7));
        delay       <= PhaseWidth'($urandom);
        base        <= PhaseWidth'($urandom);
        upper_base  <= PhaseWidth'($urandom);
        upper_group <= 10'($urandom);
        run_left = $urandom_range(40);
      end else begin
        run_left--;
      end
      step_log2 <= 4'($urandom_range(3));
      group     <= 10'($urandom);
      valid     <= 1'b1;
      tag       <= tag_t'(sent);
      sent++;
    end else begin
      valid <= 1'b0;
    end
  end

  // MODEL
  always @(posedge clk) begin
    if (rst_n && valid) begin
      expect_t     entry;
      int unsigned group_base;
      int unsigned index;
      int unsigned turn;
      group_base = (group >= upper_group) ? upper_base : base;
      for (int lane = 0; lane < Lanes; lane++) begin
        index = (group_base + ((8 * group + lane) << step_log2)) % (1 << PhaseWidth);
        turn = (index * delay) % (1 << phase_log2);
        entry.angle[lane] = 2.0 * Pi * real'(turn) / real'(1 << phase_log2);
      end
      model.push_back(entry);
      issued_at.push_back(cycle);
    end
  end

  // CHECK
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      expect_t entry;
      int unsigned issued;
      real error_re;
      real error_im;
      real error;
      entry  = model.pop_front();
      issued = issued_at.pop_front();
      if (cycle - issued != Latency || out_tag.index != 16'(checked)) begin
        $error("group %0d out after %0d cycles with tag %0d", checked, cycle - issued,
               out_tag.index);
        errors++;
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        error_re = real'(phasor[lane].re) - Unity * $cos(entry.angle[lane]);
        error_im = real'(phasor[lane].im) - Unity * $sin(entry.angle[lane]);
        error = $sqrt(error_re * error_re + error_im * error_im);
        sum_sq += error * error;
        if (error > worst) worst = error;
        if (error > WorstLimit) begin
          $error("group %0d lane %0d: (%0d, %0d) is %f LSB from the rotation", checked, lane,
                 int'(phasor[lane].re), int'(phasor[lane].im), error);
          errors++;
        end
      end
      checked++;
    end
  end

  initial begin
    real rms;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (sent == Count);
    repeat (Latency + 5) @(posedge clk);
    rms = $sqrt(sum_sq / (real'(Lanes) * real'(checked)));
    $display("%0d groups checked, worst error %f LSB, rms %f LSB", checked, worst, rms);
    if (rms > RmsLimit) begin
      $error("rms error %f LSB above %f", rms, RmsLimit);
      errors++;
    end
    if (errors == 0 && checked == Count && model.size() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
