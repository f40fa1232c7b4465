// Shared top-level bench on samples made at run time by the transmitter, plant and ADC models.
module tb;
  import eu_tb_sig_pkg::*;

  eu_tb_env #(.WatchdogCycles(12_000_000)) env ();

  // SCENE
  longint unsigned tx_seed;
  longint unsigned plant_seed;
  int              packets;
  int              lead_fb;
  int              gap_fb;
  int              tail_fb;
  real             snr_db;
  real             path_delay     [$];
  real             path_gain      [$];
  real             path_phase     [$];
  real             path_scale     [$];
  real             path_fade_hz   [$];
  real             path_fade_depth[$];

  task automatic read_scene(input string file_name);
    int    fd;
    string key;
    real   value[6];
    fd = $fopen(file_name, "r");
    if (fd == 0) $fatal(1, "tb: cannot open %s", file_name);
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      case (key)
        "tx_seed":    void'($fscanf(fd, "%d", tx_seed));
        "plant_seed": void'($fscanf(fd, "%d", plant_seed));
        "packets":    void'($fscanf(fd, "%d", packets));
        "lead_fb":    void'($fscanf(fd, "%d", lead_fb));
        "gap_fb":     void'($fscanf(fd, "%d", gap_fb));
        "tail_fb":    void'($fscanf(fd, "%d", tail_fb));
        "snr_db":     void'($fscanf(fd, "%f", snr_db));
        "path": begin
          if ($fscanf(
                  fd,
                  "%f %f %f %f %f %f",
                  value[0],
                  value[1],
                  value[2],
                  value[3],
                  value[4],
                  value[5]
              ) != 6) begin
            $fatal(1, "tb: bad path line in %s", file_name);
          end
          path_delay.push_back(value[0]);
          path_gain.push_back(value[1]);
          path_phase.push_back(value[2]);
          path_scale.push_back(value[3]);
          path_fade_hz.push_back(value[4]);
          path_fade_depth.push_back(value[5]);
        end
        default:      $fatal(1, "tb: unknown scene line %s", key);
      endcase
    end
    $fclose(fd);
    if (packets == 0 || path_delay.size() == 0)
      $fatal(1, "tb: %s has no packets or paths", file_name);
  endtask

  // MODELS
  function automatic eu_tb_tx new_tx(input eu_tb_mode mode);
    eu_tb_tx tx = new(mode, tx_seed);
    tx.packets = packets;
    tx.lead_fb = lead_fb;
    tx.gap_fb  = gap_fb;
    return tx;
  endfunction

  // The noise-free plant takes the same seed, so its faders draw the same gains.
  function automatic eu_tb_plant new_plant(input eu_tb_mode mode, input eu_tb_tx tx,
                                           input bit noise_on);
    eu_tb_plant plant = new(tx, mode.fc_hz(), mode.bw_hz(), plant_seed);
    foreach (path_delay[p]) begin
      plant.add_path(path_delay[p], path_gain[p], path_phase[p], path_scale[p], path_fade_hz[p],
                     path_fade_depth[p]);
    end
    for (int h = 0; h < NumHydrophones; h++) plant.snr_db[h] = snr_db;
    plant.noise_on = noise_on;
    return plant;
  endfunction

  function automatic longint stream_frames(input eu_tb_mode mode);
    real longest = 0.0;
    real span_fb;
    foreach (path_scale[p]) if (path_scale[p] > longest) longest = path_scale[p];
    span_fb = lead_fb + packets * (mode.packet_fb() * (1.0 + longest) + gap_fb) + tail_fb;
    return longint'($ceil(span_fb * 2 * mode.cic_ratio));
  endfunction

  // TEST
  task automatic run_test();
    eu_tb_mode       mode = new();
    eu_tb_tx         tx;
    eu_tb_tx         clean_tx;
    eu_tb_plant      plant;
    eu_tb_plant      clean_plant;
    eu_tb_frame_link link = new();
    eu_tb_adc        converter;
    eu_tb_adc        clean_converter;
    int unsigned     seed = 1;
    longint          frames;
    longint          rest;
    longint          jobs_done_frame;
    longint unsigned clipped = 0;
    adc_frame_t      frame;
    bit              reached;
    bit              stimulus_ok = 1'b1;

    void'($value$plusargs("seed=%d", seed));
    read_scene("scene.txt");
    env.start_up(20 + seed % 7);
    env.run_config("config.txt");
    mode.load_config("config.txt");
    frames = stream_frames(mode);

    // noise-free capture, made ahead in zero time
    clean_tx = new_tx(mode);
    clean_plant = new_plant(mode, clean_tx, 1'b0);
    clean_converter = new(clean_plant);
    clean_converter.write_hex_to("adc_clean.hex");
    clean_converter.start();
    repeat (frames) void'(clean_converter.next_frame());
    $fclose(clean_converter.hex_fd);
    clean_converter.hex_fd = 0;

    // noisy capture, streamed through the driver
    tx = new_tx(mode);
    tx.write_bits_to("tx_bits.txt");
    plant = new_plant(mode, tx, 1'b1);
    converter = new(plant, link);
    converter.write_hex_to("adc.hex");
    converter.start();
    env.adc.attach(link);
    env.adc.start();
    fork
      converter.run(frames);
    join_none
    $display("tb: %0d ADC frames planned, %0d packets, %0d paths, SNR %.1f dB", frames, packets,
             path_delay.size(), snr_db);

    env.wait_jobs(packets[15:0],
                  longint'(real'(frames) * 128.0 * env.adc.half_period / 3.0ns) + 1_000_000,
                  reached);
    if (!reached) $display("tb: only part of the %0d jobs completed", packets);
    jobs_done_frame = longint'(env.adc.frames_sent);

    // The frames after the last job are made without the driver, so that adc.hex holds the
    // whole plan. The driver is stopped first and given a frame time to let go of the link.
    env.adc.stop();
    repeat (80) @(posedge env.tdm_bclk);
    rest = env.adc.frames_left();
    repeat (rest) link.frames.get(frame);
    @(posedge env.clk);
    if (!env.adc.done() || converter.frames_made != frames) begin
      $display("tb: stream not complete, %0d of %0d frames made", converter.frames_made, frames);
      stimulus_ok = 1'b0;
    end
    tx.close();
    if (tx.built != packets || clean_tx.built != packets) begin
      $display("tb: %0d and %0d packets built, %0d planned", tx.built, clean_tx.built, packets);
      stimulus_ok = 1'b0;
    end
    foreach (converter.clipped[h]) clipped += converter.clipped[h];
    if (clipped != 0) begin
      $display("tb: %0d samples clipped at the ADC", clipped);
      stimulus_ok = 1'b0;
    end
    $display("tb: %0d frames played until the last job, %0d made after it", jobs_done_frame, rest);

    env.run_dumps("dumps.txt");
    env.finish(reached && stimulus_ok);
  endtask

  initial run_test();
endmodule
