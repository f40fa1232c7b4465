// One-path plant against a pulse train: delay, time dilation, gain and array offset.
module tb;
  import eu_tb_sig_pkg::*;

  localparam real PulseSigma = 100e-6;  // seconds
  localparam real PulsePeriod = 20e-3;
  localparam int PulseCount = 24;
  localparam real FcHz = 60e3;
  localparam real Gain = 0.8;

  // Gaussian pulses every PulsePeriod, the first at one period
  class pulse_source extends eu_tb_source;
    virtual function void produce(input longint index, output real re, output real im);
      real t = index / FsHz;
      int  k = int'($floor(t / PulsePeriod + 0.5));
      real offset = t - k * PulsePeriod;
      re = 0.0;
      im = 0.0;
      if (k >= 1 && k <= PulseCount) re = $exp(-offset * offset / (2.0 * PulseSigma * PulseSigma));
    endfunction
  endclass

  int failures = 0;

  function automatic void expect_near(input string what, input real got, input real want,
                                      input real tolerance);
    bit ok = (got - want <= tolerance) && (want - got <= tolerance);
    $display("%s %14.9f, expected %14.9f +- %.3g %s", what, got, want, tolerance, ok ? "" : "FAIL");
    if (!ok) failures++;
  endfunction

  // Runs one path and fits arrival time against transmit time on hydrophones 0 and 7.
  task automatic run_case(input real delay_s, input real scale);
    pulse_source source = new();
    eu_tb_plant plant = new(source, FcHz, 48e3, 7);
    real pressure[NumHydrophones];
    longint frames;
    real energy[2][PulseCount];
    real moment[2][PulseCount];
    real arrival[2][PulseCount];
    real fit_slope[2];
    real fit_icept[2];
    int channel[2] = '{0, 7};

    plant.noise_on = 1'b0;
    plant.add_path(delay_s, Gain, 0.3, scale);
    plant.start();
    foreach (energy[c, k]) begin
      energy[c][k] = 0.0;
      moment[c][k] = 0.0;
    end

    // energy centroid of each received pulse
    frames = longint'(((PulseCount + 0.5) * PulsePeriod * (1.0 + scale) + delay_s) * FsHz);
    for (longint n = 0; n < frames; n++) begin
      real t = n / FsHz;
      int  k = int'($floor(((t - delay_s) / (1.0 + scale)) / PulsePeriod + 0.5));
      plant.step(pressure);
      if (k < 1 || k > PulseCount) continue;
      for (int c = 0; c < 2; c++) begin
        real power = pressure[channel[c]] * pressure[channel[c]];
        energy[c][k-1] += power;
        moment[c][k-1] += power * t;
      end
    end

    // least-squares line through the arrivals
    for (int c = 0; c < 2; c++) begin
      real sx = 0.0, sy = 0.0, sxx = 0.0, sxy = 0.0;
      for (int k = 0; k < PulseCount; k++) begin
        real x = (k + 1) * PulsePeriod;
        arrival[c][k] = moment[c][k] / energy[c][k];
        sx += x;
        sy += arrival[c][k];
        sxx += x * x;
        sxy += x * arrival[c][k];
      end
      fit_slope[c] = (PulseCount * sxy - sx * sy) / (PulseCount * sxx - sx * sx);
      fit_icept[c] = (sy - fit_slope[c] * sx) / PulseCount;
    end

    $display("case: delay %.6f ms, scale %.6f", delay_s * 1e3, scale);
    expect_near("dilation 1 + a, hydrophone 0", fit_slope[0], 1.0 + scale, 1e-7);
    expect_near("delay in us, hydrophone 0", fit_icept[0] * 1e6, delay_s * 1e6, 0.01);
    expect_near("array offset in us, hydrophone 7", (fit_icept[1] - fit_icept[0]) * 1e6,
                plant.offset_s[7] * 1e6, 0.01);
    // A dilated pulse is longer by 1 + a, so its energy grows by the same factor.
    expect_near("pulse energy over the input's", energy[0][5] / (FsHz * PulseSigma * $sqrt(Pi
                ) / 2.0), Gain * Gain * (1.0 + scale), 1e-3);
  endtask

  initial begin
    run_case(1.2345678e-3, 0.005);
    run_case(3.3e-3, -0.0073);
    run_case(0.25e-3, 0.0);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d checks out of range", failures);
    $finish;
  end
endmodule
