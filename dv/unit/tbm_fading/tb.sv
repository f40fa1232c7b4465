// Fading against Clarke's autocorrelation and level-crossing rate, alone and in the plant.
module tb;
  import eu_tb_sig_pkg::*;

  localparam int Faders = 64;
  localparam real SpreadHz = 5.0;
  localparam real StepSeconds = 2e-3;
  localparam int Steps = 50_000;  // 100 s per fader
  localparam int Lags = 6;
  localparam real LagSeconds[Lags] = '{0.01, 0.02, 0.04, 0.0766, 0.12, 0.2};

  // constant envelope, so the received envelope is the fading gain itself
  class steady_source extends eu_tb_source;
    virtual function void produce(input longint index, output real re, output real im);
      re = 1.0;
      im = 0.0;
    endfunction
  endclass

  int failures = 0;

  function automatic void expect_near(input string what, input real got, input real want,
                                      input real tolerance);
    bit ok = (got - want <= tolerance) && (want - got <= tolerance);
    $display("%s %9.4f, expected %9.4f +- %.3g %s", what, got, want, tolerance, ok ? "" : "FAIL");
    if (!ok) failures++;
  endfunction

  // Bessel function J0 by its power series, enough terms for arguments up to 10
  function automatic real bessel_j0(input real x);
    real term = 1.0;
    real sum = 1.0;
    for (int k = 1; k < 40; k++) begin
      term = -term * (x / (2.0 * k)) * (x / (2.0 * k));
      sum += term;
    end
    return sum;
  endfunction

  task automatic check_rayleigh();
    eu_tb_rand rng = new(5);
    real history_re[][];
    real history_im[][];
    real power = 0.0;
    real correlation_re[Lags];
    int lag_steps[Lags];
    longint crossings = 0;

    history_re = new[Faders];
    history_im = new[Faders];
    for (int f = 0; f < Faders; f++) begin
      eu_tb_fader fader = new(rng, SpreadHz, 1.0, StepSeconds);
      history_re[f] = new[Steps];
      history_im[f] = new[Steps];
      for (int i = 0; i < Steps; i++) begin
        real re;
        real im;
        fader.value(re, im);
        history_re[f][i] = re;
        history_im[f][i] = im;
        fader.advance();
      end
    end

    // power and upward crossings of the rms level
    for (int f = 0; f < Faders; f++) begin
      real previous = 0.0;
      for (int i = 0; i < Steps; i++) begin
        real level = history_re[f][i] ** 2 + history_im[f][i] ** 2;
        power += level;
        if (i > 0 && previous < 1.0 && level >= 1.0) crossings++;
        previous = level;
      end
    end
    power /= real'(Faders) * Steps;
    expect_near("Rayleigh mean power", power, 1.0, 0.05);

    // The ensemble autocorrelation of Clarke's model is J0(2 pi fd tau).
    for (int l = 0; l < Lags; l++) begin
      real sum = 0.0;
      lag_steps[l] = int'(LagSeconds[l] / StepSeconds);
      for (int f = 0; f < Faders; f++) begin
        for (int i = 0; i + lag_steps[l] < Steps; i++) begin
          sum += history_re[f][i] * history_re[f][i+lag_steps[l]] +
              history_im[f][i] * history_im[f][i+lag_steps[l]];
        end
      end
      correlation_re[l] = sum / (real'(Faders) * (Steps - lag_steps[l]));
      expect_near($sformatf("autocorrelation at %5.1f ms", lag_steps[l] * StepSeconds * 1e3),
                  correlation_re[l] / power, bessel_j0(
                  2.0 * Pi * SpreadHz * lag_steps[l] * StepSeconds), 0.05);
    end

    // Rayleigh level-crossing rate at the rms level: sqrt(2 pi) fd rho exp(-rho^2), rho = 1
    expect_near("crossings per second at rms",
                real'(crossings) / (real'(Faders) * Steps * StepSeconds), $sqrt(2.0 * Pi
                ) * SpreadHz * $exp(-1.0), 0.08 * $sqrt(2.0 * Pi) * SpreadHz * $exp(-1.0));
  endtask

  task automatic check_rice();
    eu_tb_rand rng = new(9);
    real depth = 0.3;
    real mean_re = 0.0;
    real power = 0.0;
    for (int f = 0; f < Faders; f++) begin
      eu_tb_fader fader = new(rng, SpreadHz, depth, StepSeconds);
      for (int i = 0; i < Steps / 10; i++) begin
        real re;
        real im;
        fader.value(re, im);
        mean_re += re;
        power += re * re + im * im;
        fader.advance();
      end
    end
    mean_re /= real'(Faders) * (Steps / 10);
    power /= real'(Faders) * (Steps / 10);
    expect_near("Rice mean, fixed part", mean_re, $sqrt(1.0 - depth), 0.03);
    expect_near("Rice scattered power", power - mean_re * mean_re, depth, 0.03);
  endtask

  // The same statistics through the plant, which turns its faders every 16 frames. A block of 48
  // frames holds exactly 15 cycles of 2 fc at 60 kHz, so its mean removes the mixing image.
  task automatic check_plant();
    localparam real PlantSpreadHz = 100.0;
    localparam int Block = 48;
    localparam int Blocks = 2800;
    localparam int PlantLags = 4;
    localparam int LagBlocks[PlantLags] = '{4, 8, 31, 48};
    steady_source source = new();
    eu_tb_plant plant = new(source, 60e3, 48e3, 3);
    real pressure[NumHydrophones];
    real gain_re[NumHydrophones][Blocks];
    real gain_im[NumHydrophones][Blocks];
    real power = 0.0;

    plant.noise_on = 1'b0;
    plant.add_path(0.0, 1.0, 0.0, 0.0, PlantSpreadHz, 1.0);
    plant.start();
    foreach (gain_re[h, b]) begin
      gain_re[h][b] = 0.0;
      gain_im[h][b] = 0.0;
    end
    for (int b = 0; b < Blocks; b++) begin
      for (int i = 0; i < Block; i++) begin
        longint n = longint'(b) * Block + i;
        real angle = 2.0 * Pi * 60e3 * n / FsHz;
        plant.step(pressure);
        for (int h = 0; h < NumHydrophones; h++) begin
          gain_re[h][b] += 2.0 * pressure[h] * $cos(angle) / Block;
          gain_im[h][b] -= 2.0 * pressure[h] * $sin(angle) / Block;
        end
      end
    end
    foreach (gain_re[h, b]) power += gain_re[h][b] ** 2 + gain_im[h][b] ** 2;
    power /= real'(NumHydrophones) * Blocks;
    expect_near("plant, mean fading power", power, 1.0, 0.15);
    for (int l = 0; l < PlantLags; l++) begin
      real sum = 0.0;
      real lag_seconds = LagBlocks[l] * Block / FsHz;
      for (int h = 0; h < NumHydrophones; h++) begin
        for (int b = 0; b + LagBlocks[l] < Blocks; b++) begin
          sum += gain_re[h][b] * gain_re[h][b+LagBlocks[l]] +
              gain_im[h][b] * gain_im[h][b+LagBlocks[l]];
        end
      end
      sum /= real'(NumHydrophones) * (Blocks - LagBlocks[l]) * power;
      expect_near($sformatf("plant, autocorrelation at %4.2f ms", lag_seconds * 1e3), sum,
                  bessel_j0(2.0 * Pi * PlantSpreadHz * lag_seconds), 0.12);
    end
  endtask

  initial begin
    check_rayleigh();
    check_rice();
    check_plant();
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d checks out of range", failures);
    $finish;
  end
endmodule
