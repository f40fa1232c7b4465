// Ambient noise through the ADC: slope, level against the set SNR, dead and clipping hydrophones.
module tb;
  import eu_tb_sig_pkg::*;

  localparam int Frames = 1 << 17;
  localparam int Segment = 4096;
  localparam real FcHz = 60e3;
  localparam real BwHz = 48e3;
  localparam real SlopeDb = -17.0;
  localparam int Dead = 6;
  localparam int Clipping = 7;

  int failures = 0;

  function automatic void expect_near(input string what, input real got, input real want,
                                      input real tolerance);
    bit ok = (got - want <= tolerance) && (want - got <= tolerance);
    $display("%s %10.4f, expected %10.4f +- %.3g %s", what, got, want, tolerance, ok ? "" : "FAIL");
    if (!ok) failures++;
  endfunction

  task automatic check_noise();
    eu_tb_source silent = new();
    eu_tb_plant plant = new(silent, FcHz, BwHz, 11);
    eu_tb_adc adc = new(plant);
    adc_frame_t frame;
    real samples[NumHydrophones][];
    real psd[NumHydrophones][];
    real window[Segment];
    real window_power = 0.0;
    real bin_hz = FsHz / Segment;
    int segments = 0;
    longint unsigned nonzero_dead = 0;

    // A silent source with one unit path sets the reference power to 0.5.
    plant.add_path(0.0, 1.0, 0.0, 0.0);
    plant.slope_db = SlopeDb;
    for (int h = 0; h < NumHydrophones; h++) plant.snr_db[h] = 3.0 * h + 3.0;
    plant.level[Dead] = 0.0;
    plant.level[Clipping] = 40.0;
    plant.snr_db[Clipping] = 0.0;
    adc.start();

    // capture
    for (int h = 0; h < NumHydrophones; h++) begin
      samples[h] = new[Frames];
      psd[h] = new[Segment / 2 + 1];
      foreach (psd[h][k]) psd[h][k] = 0.0;
    end
    for (int n = 0; n < Frames; n++) begin
      frame = adc.next_frame();
      for (int h = 0; h < NumHydrophones; h++) samples[h][n] = real'($signed(frame[h]));
      if (frame[Dead] != 0) nonzero_dead++;
    end

    // Welch PSD, Hann window, half overlap, one-sided in counts squared per bin
    for (int i = 0; i < Segment; i++) begin
      window[i] = 0.5 - 0.5 * $cos(2.0 * Pi * i / Segment);
      window_power += window[i] * window[i];
    end
    for (int start = 0; start + Segment <= Frames; start += Segment / 2) begin
      segments++;
      for (int h = 0; h < NumHydrophones; h++) begin
        real re[] = new[Segment];
        real im[] = new[Segment];
        for (int i = 0; i < Segment; i++) begin
          re[i] = samples[h][start+i] * window[i];
          im[i] = 0.0;
        end
        eu_tb_dsp::fft(re, im, 1'b0);
        for (int k = 0; k <= Segment / 2; k++) begin
          real scale = (k == 0 || k == Segment / 2) ? 1.0 : 2.0;
          psd[h][k] += scale * (re[k] * re[k] + im[k] * im[k]) / (window_power * Segment);
        end
      end
    end
    foreach (psd[h, k]) psd[h][k] /= segments;

    // slope over 1 kHz to 100 kHz and level inside fc +- B/2
    for (int h = 0; h < Dead; h++) begin
      real sx = 0.0, sy = 0.0, sxx = 0.0, sxy = 0.0;
      real band = 0.0;
      real want;
      int  count = 0;
      for (int k = 1; k <= Segment / 2; k++) begin
        real freq = k * bin_hz;
        if (freq >= 1e3 && freq <= 100e3) begin
          real x = $log10(freq);
          real y = 10.0 * $log10(psd[h][k]);
          sx += x;
          sy += y;
          sxx += x * x;
          sxy += x * y;
          count++;
        end
        if (freq >= FcHz - BwHz / 2 && freq < FcHz + BwHz / 2) band += psd[h][k];
      end
      // The ADC puts the nominal signal at level_dbfs, so the noise sits SNR below that.
      want = 20.0 * $log10(AdcMax) + adc.level_dbfs - plant.snr_db[h];
      $display("hydrophone %0d, SNR %.1f dB", h, plant.snr_db[h]);
      expect_near("  PSD slope, dB per decade", (count * sxy - sx * sy) / (count * sxx - sx * sx),
                  SlopeDb, 0.5);
      expect_near("  in-band noise, dB re 1 count", 10.0 * $log10(band), want, 0.3);
    end

    expect_near("dead hydrophone, nonzero samples", real'(nonzero_dead), 0.0, 0.0);
    $display("clipping hydrophone, %0d of %0d samples at full scale", adc.clipped[Clipping],
             Frames);
    if (adc.clipped[Clipping] < Frames / 10) begin
      $display("FAIL: the overdriven hydrophone should clip often");
      failures++;
    end
    for (int h = 0; h < Clipping; h++) begin
      if (adc.clipped[h] != 0) begin
        $display("FAIL: hydrophone %0d clipped %0d times", h, adc.clipped[h]);
        failures++;
      end
    end
    foreach (samples[Clipping][n]) begin
      if (samples[Clipping][n] > AdcMax || samples[Clipping][n] < -AdcMax - 1) failures++;
    end
  endtask

  initial begin
    check_noise();
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d checks out of range", failures);
    $finish;
  end
endmodule
