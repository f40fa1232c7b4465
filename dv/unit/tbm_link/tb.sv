// Models streamed through the TDM driver at run time, and the reference receiver on adc.hex.
module tb;
  import eu_tb_sig_pkg::*;

  localparam real Scale = 0.004;
  localparam int Packets = 2;
  localparam int TailFb = 1000;

  logic             bclk;
  logic             fsync;
  logic       [3:0] data;
  adc_frame_t       decoded[$];

  eu_tb_tdm_drv drv (
      .bclk_o (bclk),
      .fsync_o(fsync),
      .data_o (data)
  );

  eu_tb_watchdog #(.DefaultLimit(6_000_000)) u_watchdog (.clk_i(bclk));

  // DESERIALIZER
  // Slot s of line l is channel 2 l + s, the sample in the top 24 bits of its 32-bit slot.
  initial begin
    logic       [63:0] shift         [4];
    int                count = 0;
    bit                locked = 1'b0;
    adc_frame_t        frame;
    forever begin
      @(posedge bclk);
      if (fsync) begin
        locked = 1'b1;
        count  = 0;
      end
      if (locked) begin
        for (int line = 0; line < 4; line++) shift[line] = {shift[line][62:0], data[line]};
        count++;
        if (count == 64) begin
          for (int line = 0; line < 4; line++) begin
            frame[2*line]   = shift[line][63:40];
            frame[2*line+1] = shift[line][31:8];
          end
          decoded.push_back(frame);
          count = 0;
        end
      end
    end
  end

  task automatic run_chain();
    eu_tb_mode              mode = new();
    eu_tb_tx                tx;
    eu_tb_plant             plant;
    eu_tb_frame_link        link = new();
    eu_tb_adc               adc;
    longint                 frames;
    int                     fd;
    int                     first = 0;
    int                     errors = 0;
    logic            [23:0] word         [NumHydrophones];

    mode.load_config("config.txt");
    tx = new(mode, 21);
    tx.packets = Packets;
    tx.gap_fb = 400;
    tx.write_bits_to("tx_bits.txt");
    plant = new(tx, mode.fc_hz(), mode.bw_hz(), 22);
    plant.add_path(0.0, 1.0, 0.4, Scale);
    plant.add_path(0.10e-3, 0.5, 1.3, Scale + 2e-5, 2.0, 0.3);
    plant.add_path(0.21e-3, 0.35, 2.0, Scale - 1e-5, 2.0, 0.3);
    for (int h = 0; h < NumHydrophones; h++) plant.snr_db[h] = 15.0;
    adc = new(plant, link);
    adc.write_hex_to("adc.hex");
    adc.start();
    frames = longint'((tx.lead_fb + Packets * (mode.packet_fb() * (1.0 + Scale) + tx.gap_fb) +
                       TailFb) * 2 * mode.cic_ratio);

    // stream through the driver at twelve times the real bit rate
    drv.set_rate(3.333ns);
    drv.attach(link);
    drv.start();
    fork
      adc.run(frames);
    join_none
    while (!drv.done()) @(posedge bclk);
    repeat (200) @(posedge bclk);
    tx.close();
    $display("%0d frames streamed, %0d packets built, %0d frames left, %0d decoded", frames,
             tx.built, drv.frames_left(), decoded.size());

    // The lines carry idle zero frames until the first streamed one.
    while (first < decoded.size() && decoded[first] == '0) first++;
    fd = $fopen("adc.hex", "r");
    for (longint i = 0; i < frames; i++) begin
      adc_frame_t want;
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h",
              word[0],
              word[1],
              word[2],
              word[3],
              word[4],
              word[5],
              word[6],
              word[7]
          ) != 8) begin
        $display("adc.hex ends after %0d frames", i);
        errors++;
        break;
      end
      for (int h = 0; h < NumHydrophones; h++) want[h] = word[h];
      if (first + i >= decoded.size() || decoded[first+i] != want) errors++;
    end
    $fclose(fd);
    if (drv.frames_sent != frames || tx.built != Packets) errors++;
    $display("%0d frames differ between the lines and adc.hex", errors);

    fd = $fopen("scenario.txt", "w");
    $fdisplay(fd, "scale %.9f", Scale);
    $fdisplay(fd, "packets %0d", Packets);
    $fclose(fd);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
  endtask

  initial begin
    run_chain();
    $finish;
  end
endmodule
