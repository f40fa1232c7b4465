// TDM resets at many phases of the core clock while frames wait in the clock-crossing FIFO.
`timescale 1ps / 1ps

module tb;
  import eu_pkg::*;

  localparam int unsigned CorePeriod = 3000;
  localparam int unsigned SlowHalf = 6000;
  localparam int unsigned Trials = 32;
  localparam int unsigned FramesAfter = 12;  // required frames after each reset
  localparam logic [31:0] NcoWord = 32'h1f9a_6b51;

  logic                   clk;
  logic                   rst_n;
  logic                   bclk;
  logic                   tdm_rst_n;
  logic                   fsync;
  logic            [ 3:0] tdm_data;
  logic                   enable;
  eu_mode_t               mode;
  eu_tbl_wr_t             tbl_wr;
  logic                   bb_valid;
  eu_bb_frame_t           bb_frame;
  logic                   bb_skip;
  frame_idx_t             bb_next_index;
  eu_health_t             health;
  logic            [31:0] gap_count;

  int unsigned            bclk_half;
  int unsigned            errors;
  longint unsigned        cycle;
  int unsigned            frame_errs;
  int unsigned            gap_pulses;
  int unsigned            outputs;
  int                     out_fd;
  int                     taken_fd;

  // CLOCKS AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  initial begin
    bclk      = 1'b0;
    bclk_half = SlowHalf;
    #1300;
    forever #(bclk_half) bclk = ~bclk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  eu_tb_watchdog #(.DefaultLimit(400_000)) u_watchdog (.clk_i(clk));

  // DUT
  eu_capture u_dut (
      .tdm_bclk_i     (bclk),
      .tdm_rst_ni     (tdm_rst_n),
      .tdm_fsync_i    (fsync),
      .tdm_data_i     (tdm_data),
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enable_i       (enable),
      .mode_i         (mode),
      .tbl_wr_i       (tbl_wr),
      .bb_valid_o     (bb_valid),
      .bb_frame_o     (bb_frame),
      .bb_skip_o      (bb_skip),
      .bb_next_index_o(bb_next_index),
      .health_o       (health),
      .gap_count_o    (gap_count)
  );

  // SENT AND TAKEN FRAMES
  // Frames of a burst cut by a TDM reset are optional, and those lost must be the last ones
  // written before the reset. Every frame after a reset must be taken, in order and intact.
  typedef struct {
    logic [7:0][23:0] samples;
    bit               required;
    int               trial;
  } sent_t;

  sent_t sent       [$];
  int    lost_trial;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_ddc.accept) begin
      logic [191:0] got;
      got = u_dut.fifo_frame;
      while (sent.size() > 0 && sent[0].samples != got && !sent[0].required) begin
        lost_trial = sent[0].trial;
        void'(sent.pop_front());
      end
      if (sent.size() == 0 || sent[0].samples != got) begin
        $display("ERROR: frame taken at cycle %0d is none of the frames sent", cycle);
        errors++;
      end else begin
        if (!sent[0].required && sent[0].trial == lost_trial) begin
          $display("ERROR: trial %0d lost a frame ahead of one that was taken", lost_trial);
          errors++;
        end
        for (int c = 0; c < 8; c++) begin
          logic signed [23:0] sample;
          sample = sent[0].samples[c];
          $fwrite(taken_fd, " %0d", sample);
        end
        $fwrite(taken_fd, "\n");
        void'(sent.pop_front());
      end
    end
    if (rst_n && health.frame_err) frame_errs++;
    if (rst_n && health.gap) gap_pulses++;
  end

  // OUTPUTS OWED
  // The enable stays high, so there is no stop, and at every gap the next index counts the outputs
  // of the frames taken before the cycle the core saw it.
  capture_stop_chk u_stop_chk (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .enable_i    (enable),
      .ratio_i     (mode.cic_ratio),
      .pop_i       (u_dut.frame_pop),
      .take_i      (u_dut.frame_take),
      .bb_valid_i  (bb_valid),
      .bb_index_i  (bb_frame.index),
      .skip_i      (bb_skip),
      .next_index_i(bb_next_index),
      .gap_i       (health.gap)
  );

  // CORE CLOCK EDGES
  // While the core runs, the FIFO's empty flag that the DDC reads may change only on a core clock
  // edge, whatever the phase of a TDM reset.
  realtime clk_rise;

  always @(posedge clk) clk_rise = $realtime;

  always @(u_dut.fifo_empty) begin
    if (rst_n && $realtime != clk_rise) begin
      $display("ERROR: FIFO empty flag changed at %0t, off the core clock edge at %0t", $realtime,
               clk_rise);
      errors++;
    end
  end

  // BASEBAND OUTPUT
  frame_idx_t next_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_index <= '0;
    end else if (bb_valid) begin
      if (bb_frame.index != next_index) begin
        $display("ERROR: baseband index %0d, expected %0d", bb_frame.index, next_index);
        errors++;
      end
      next_index <= next_index + 1;
      outputs++;
      $fwrite(out_fd, "%0d", bb_frame.index);
      for (int c = 0; c < 8; c++) begin
        logic [31:0] value;
        value = bb_frame.sample[c];
        $fwrite(out_fd, " %04x %04x", value[31:16], value[15:0]);
      end
      $fwrite(out_fd, "\n");
    end
  end

  // TDM DRIVER
  bit          stop;
  int unsigned frames_sent;

  // A frame that is cut by stop is not queued.
  task automatic send_frame(input bit required, input int trial);
    logic [ 7:0][23:0] samples;
    logic [ 7:0]       junk;
    logic [31:0]       slot;
    for (int c = 0; c < 8; c++) samples[c] = 24'($urandom);
    for (int unsigned b = 0; b < 64; b++) begin
      @(negedge bclk);
      if (stop) begin
        fsync    = 1'b0;
        tdm_data = '0;
        return;
      end
      fsync = (b == 0);
      for (int line = 0; line < 4; line++) begin
        junk           = 8'($urandom);
        slot           = {samples[2*line+b/32], junk};
        tdm_data[line] = slot[31-(b%32)];
      end
    end
    sent.push_back('{samples, required, trial});
    frames_sent++;
  endtask

  task automatic idle_bits(input int unsigned count);
    for (int unsigned b = 0; b < count; b++) begin
      @(negedge bclk);
      fsync    = 1'b0;
      tdm_data = 4'($urandom);
    end
  endtask

  // RESET PHASES
  // Most trials step the fall of tdm_rst_ni across the core clock period. The others put it
  // exactly on a rising edge, once after the clock process in that time step and once from a
  // wait that ends in the same time step as the clock's own.
  function automatic int unsigned offset_of(input int unsigned trial);
    int unsigned special[8] = '{0, 0, 1, 2999, 1499, 1500, 0, 2};
    return (trial < 24) ? trial * (CorePeriod / 24) : special[trial-24];
  endfunction

  function automatic bit before_edge(input int unsigned trial);
    return trial == 25 || trial == 30;
  endfunction

  function automatic int unsigned waiting();
    return int'(u_dut.u_fifo.wbin_q - u_dut.u_fifo.rbin_q) % 16;
  endfunction

  // SEQUENCE
  initial begin
    int unsigned        seed;
    int unsigned        ratio;
    int unsigned        shift;
    int unsigned        fast_half;
    int unsigned        gaps_before;
    int unsigned        pulses_before;
    int unsigned        errs_before;
    int unsigned        outputs_before;
    int unsigned        queued;
    int unsigned        min_waiting;
    int                 fd;
    logic        [17:0] taps           [32];

    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // R = 1 needs about 33 core cycles per frame and larger ratios 17, so the bursts are faster
    ratio            = 1 + (seed - 1) % 3;
    shift            = (ratio == 1) ? 0 : (ratio == 2) ? 5 : 8;
    fast_half        = (ratio == 1) ? 400 : 200;
    errors           = 0;
    cycle            = 0;
    frame_errs       = 0;
    gap_pulses       = 0;
    outputs          = 0;
    lost_trial       = -1;
    stop             = 1'b0;
    frames_sent      = 0;
    min_waiting      = 8;
    out_fd           = $fopen("out.txt", "w");
    taken_fd         = $fopen("taken.txt", "w");
    rst_n            = 1'b0;
    tdm_rst_n        = 1'b0;
    enable           = 1'b1;
    fsync            = 1'b0;
    tdm_data         = '0;
    tbl_wr           = '0;
    mode             = '0;
    mode.nco_word    = NcoWord;
    mode.cic_ratio   = 7'(ratio);
    mode.cic_shift   = 5'(shift);
    mode.fir_bank    = 1'b1;
    mode.clip_level  = 24'h7fffff;
    mode.clip_limit  = 16'hffff;
    mode.health_log2 = 5'd8;

    fd               = $fopen("params.txt", "w");
    $fwrite(fd, "%0d %0d %08x\n", ratio, shift, NcoWord);
    for (int k = 0; k < 32; k++) begin
      taps[k] = 18'($signed($urandom % (1 << 15)) - (1 << 14));
      $fwrite(fd, " %0d", $signed(taps[k]));
    end
    $fwrite(fd, "\n");
    $fclose(fd);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge bclk);
    tdm_rst_n = 1'b1;
    for (int k = 0; k < 32; k++) begin
      @(posedge clk);
      tbl_wr          <= '0;
      tbl_wr.valid    <= 1'b1;
      tbl_wr.table_id <= TblDdcFir;
      tbl_wr.bank     <= 1'b1;
      tbl_wr.addr     <= 14'(k);
      tbl_wr.data     <= 32'(taps[k]);
    end
    @(posedge clk);
    tbl_wr <= '0;
    idle_bits(4);
    for (int n = 0; n < 8; n++) send_frame(1'b1, -1);

    for (int unsigned trial = 0; trial < Trials; trial++) begin
      gaps_before   = gap_count;
      pulses_before = gap_pulses;
      errs_before   = frame_errs;

      // a fast burst builds a backlog, and the reset falls while frames wait
      bclk_half     = fast_half;
      stop          = 1'b0;
      fork
        while (!stop) send_frame(1'b0, trial);
        begin
          queued = frames_sent;
          wait (frames_sent >= queued + 2 + trial % 3);
          do @(negedge clk); while (waiting() < 2);
          if (before_edge(trial)) begin
            @(negedge clk);
            #(CorePeriod / 2);
          end else begin
            @(posedge clk);
            #(offset_of(trial));
          end
          if (waiting() < min_waiting) min_waiting = waiting();
          if (waiting() == 0) begin
            $display("ERROR: trial %0d: no frame waited in the FIFO at the reset", trial);
            errors++;
          end
          tdm_rst_n = 1'b0;
          stop      = 1'b1;
        end
      join

      // released at a phase of its own, then steady frames
      #(20_000 + 1_337 * trial);
      tdm_rst_n      = 1'b1;
      stop           = 1'b0;
      bclk_half      = SlowHalf;
      outputs_before = outputs;
      idle_bits(4);
      for (int n = 0; n < FramesAfter; n++) send_frame(1'b1, trial);

      if (gap_count - gaps_before != 1 || gap_pulses - pulses_before != 1
          || frame_errs != errs_before) begin
        $display("ERROR: trial %0d: gap count up by %0d, %0d gap pulses, %0d framing errors", trial,
                 gap_count - gaps_before, gap_pulses - pulses_before, frame_errs - errs_before);
        errors++;
      end
      if (outputs == outputs_before) begin
        $display("ERROR: trial %0d: no baseband output after the reset", trial);
        errors++;
      end
    end

    // drain, the gaps counted first because the silent lines then give a late sync
    gaps_before = gap_count;
    for (int n = 0; n < 2; n++) send_frame(1'b0, Trials);
    repeat (400) @(posedge clk);
    if (sent.size() > 2 || (sent.size() > 0 && sent[0].required)) begin
      $display("ERROR: %0d frames still expected", sent.size());
      errors++;
    end
    $fclose(out_fd);
    $fclose(taken_fd);
    $display("R=%0d: %0d TDM resets, at least %0d frames waiting at each, %0d gaps, %0d outputs",
             ratio, Trials, min_waiting, gaps_before, outputs);
    $display("next index checked at %0d gaps, take to output at most %0d core cycles",
             u_stop_chk.gap_checks, u_stop_chk.latency_max);
    if (u_stop_chk.gap_checks != gap_pulses || gap_pulses < Trials || u_stop_chk.skips != 0) begin
      $display("ERROR: %0d gaps checked of %0d gap pulses, %0d stops", u_stop_chk.gap_checks,
               gap_pulses, u_stop_chk.skips);
      errors++;
    end
    errors += u_stop_chk.errors;

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
