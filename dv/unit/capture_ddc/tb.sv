// DDC bit-exactness, throughput and capture stops of the capture chain.
`timescale 1ps / 1ps

module tb;
  import eu_pkg::*;

  localparam int unsigned CorePeriod = 3000;
  localparam int unsigned MaxFrames = 4096;
  localparam int unsigned MaxGaps = 8;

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
  int                     out_fd;
  int unsigned            out_count;
  logic                   driving;

  logic            [31:0] slot_word     [MaxFrames*8];
  logic            [17:0] taps          [         32];

  // CLOCKS
  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  initial begin
    bclk      = 1'b0;
    bclk_half = 6000;
    #1700;
    forever #(bclk_half) bclk = ~bclk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  eu_tb_watchdog #(.DefaultLimit(4_500_000)) u_watchdog (.clk_i(clk));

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

  // OUTPUT DUMP
  always @(posedge clk) begin
    if (rst_n && bb_valid) begin
      $fwrite(out_fd, "%0d", bb_frame.index);
      for (int c = 0; c < 8; c++) begin
        logic [31:0] value;
        value = bb_frame.sample[c];
        $fwrite(out_fd, " %04x %04x", value[31:16], value[15:0]);
      end
      $fwrite(out_fd, "\n");
      out_count <= out_count + 1;
    end
    // The lines fall silent after the last frame, which is a late sync by design.
    if (rst_n && driving && (health.gap || health.frame_err)) begin
      $display("ERROR: unexpected capture gap at cycle %0d", cycle);
      errors++;
    end
  end

  // MODE CHANGE
  // The new carrier and ratio apply from the frame after the one counted here,
  // since both are taken when a frame is accepted.
  int          accepted;
  int          change_at;
  logic [31:0] change_word;
  logic [ 6:0] change_ratio;

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 0;
    end else if (u_dut.u_ddc.accept) begin
      accepted <= accepted + 1;
      if (change_at > 0 && accepted + 1 == change_at) begin
        mode.nco_word <= change_word;
        if (change_ratio != 0) mode.cic_ratio <= change_ratio;
      end
    end
  end

  // CAPTURE ENABLE
  // Frames popped since the core reset, discarded ones included, time the enable edges.
  int unsigned popped;
  int          discard;

  always @(posedge clk) begin
    if (!rst_n) begin
      popped <= 0;
    end else if (u_dut.frame_pop) begin
      popped <= popped + 1;
    end
  end

  // Each off period discards frames start to end - 1. Its enable falls delay cycles after the pop
  // of frame start - 1, or with from_fir after the FIR of that frame starts, which must then
  // complete an FIR pair. With end equal to start the enable is low for dip cycles between two
  // frames, and none may arrive.
  typedef struct {
    int start;
    int end_frame;
    bit from_fir;
    int delay;
    int dip;
  } gap_t;

  gap_t        gaps             [MaxGaps];
  int          gap_number;
  int unsigned outputs_at_start;

  task automatic steer_enable();
    if (discard > 0) begin
      wait (popped == discard);
      @(negedge clk);
      enable = 1'b1;
    end
    for (int g = 0; g < gap_number; g++) begin
      wait (popped == gaps[g].start);
      if (gaps[g].from_fir) do @(negedge clk); while (!u_dut.u_ddc.fir_start);
      outputs_at_start = out_count;
      repeat (gaps[g].delay) @(negedge clk);
      if (gaps[g].from_fir && out_count != outputs_at_start) begin
        $display("ERROR: output of frame %0d left before the enable fell", gaps[g].start - 1);
        errors++;
      end
      if (popped != gaps[g].start) begin
        $display("ERROR: frame %0d arrived before the enable fell", gaps[g].start);
        errors++;
      end
      enable = 1'b0;
      if (gaps[g].end_frame > gaps[g].start) begin
        wait (popped == gaps[g].end_frame);
        @(negedge clk);
      end else begin
        repeat (gaps[g].dip) @(negedge clk);
      end
      if (popped != gaps[g].end_frame) begin
        $display("ERROR: a frame arrived during the enable dip");
        errors++;
      end
      enable = 1'b1;
    end
  endtask

  // DRAIN AFTER A FALL
  // Outputs while the enable is low come from frames taken before it fell.
  int unsigned     drain_max;  // enable fall to the last output before it, core cycles
  longint unsigned fall_cycle;
  logic            enable_q;

  always @(posedge clk) begin
    enable_q <= enable;
    if (enable_q && !enable) fall_cycle = cycle;
    if (rst_n && bb_valid && !enable && cycle - fall_cycle > drain_max) begin
      drain_max = int'(cycle - fall_cycle);
    end
  end

  // THROUGHPUT PROBE
  // Accept-to-accept intervals while the FIFO never ran empty show what the DDC itself needs.
  int unsigned     since_accept;
  logic            backlog;
  int unsigned     busy_max;
  longint unsigned busy_sum;
  int unsigned     busy_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_accept <= 0;
      backlog      <= 1'b0;
    end else if (u_dut.u_ddc.accept) begin
      if (backlog && since_accept > 0) begin
        busy_sum += since_accept + 1;
        busy_count++;
        if (since_accept + 1 > busy_max) busy_max = since_accept + 1;
      end
      since_accept <= 0;
      backlog      <= 1'b1;
    end else begin
      since_accept <= since_accept + 1;
      if (u_dut.fifo_empty) backlog <= 1'b0;
    end
  end

  // TDM DRIVER
  task automatic drive_frames(input int unsigned frames);
    for (int unsigned f = 0; f < frames; f++) begin
      for (int unsigned b = 0; b < 64; b++) begin
        @(negedge bclk);
        fsync = (b == 0);
        for (int line = 0; line < 4; line++) begin
          tdm_data[line] = slot_word[f*8+2*line+b/32][31-(b%32)];
        end
      end
    end
    @(negedge bclk);
    fsync    = 1'b0;
    tdm_data = '0;
  endtask

  task automatic load_taps();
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
  endtask

  // CASES
  initial begin
    int fd;
    int case_count;
    int ratio;
    int shift;
    int frames;
    int half;
    int expected;
    logic [31:0] word;
    int new_ratio;
    int unsigned gaps_while;
    logic [31:0] new_word;
    int unsigned seed;
    int stop_fd;

    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors     = 0;
    driving    = 1'b0;
    cycle      = 0;
    busy_max   = 0;
    busy_sum   = 0;
    busy_count = 0;
    drain_max  = 0;
    fall_cycle = 0;
    rst_n      = 1'b0;
    tdm_rst_n  = 1'b0;
    enable     = 1'b0;
    fsync      = 1'b0;
    tdm_data   = '0;
    tbl_wr     = '0;
    mode       = '0;

    fd         = $fopen("cases.txt", "r");
    if (fd == 0) $fatal(1, "cases.txt missing");
    void'($fscanf(fd, "%d", case_count));
    for (int number = 0; number < case_count; number++) begin
      void'($fscanf(
          fd,
          "%d %d %h %d %d %d %h %d %d %d %d",
          ratio,
          shift,
          word,
          frames,
          half,
          change_at,
          new_word,
          new_ratio,
          expected,
          discard,
          gap_number
      ));
      if (gap_number > MaxGaps) $fatal(1, "case %0d: %0d off periods", number, gap_number);
      for (int g = 0; g < gap_number; g++) begin
        int from_fir;
        int owed;  // checked after the simulation
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d",
            gaps[g].start,
            gaps[g].end_frame,
            from_fir,
            gaps[g].delay,
            gaps[g].dip,
            owed
        ));
        gaps[g].from_fir = (from_fir != 0);
      end
      change_word  = new_word;
      change_ratio = 7'(new_ratio);
      $readmemh($sformatf("taps_%0d.hex", number), taps);
      $readmemh($sformatf("adc_%0d.hex", number), slot_word, 0, frames * 8 - 1);
      out_fd    = $fopen($sformatf("out_%0d.txt", number), "w");
      out_count = 0;
      u_stop_chk.clear_counts();

      // reset both domains, then configure
      rst_n            = 1'b0;
      tdm_rst_n        = 1'b0;
      bclk_half        = half;
      mode.nco_word    = word;
      mode.cic_ratio   = 7'(ratio);
      mode.cic_shift   = 5'(shift);
      mode.fir_bank    = 1'b1;
      mode.clip_level  = 24'h7fffff;
      mode.clip_limit  = 16'hffff;
      mode.health_log2 = 5'd8;
      repeat (5) @(posedge clk);
      rst_n <= 1'b1;
      repeat (3) @(posedge bclk);
      tdm_rst_n = 1'b1;
      load_taps();
      enable = (discard == 0);
      repeat (4) @(posedge bclk);

      driving = 1'b1;
      fork
        drive_frames(frames);
        steer_enable();
      join
      driving    = 1'b0;
      gaps_while = gap_count;
      fork
        begin
          wait (out_count == expected);
        end
        begin
          repeat (4000) @(posedge clk);
        end
      join_any
      disable fork;
      repeat (400) @(posedge clk);
      $fclose(out_fd);
      if (out_count != expected) begin
        $display("ERROR: case %0d: %0d output frames, expected %0d", number, out_count, expected);
        errors++;
      end
      if (gaps_while != 0) begin
        $display("ERROR: case %0d: %0d capture gaps", number, gaps_while);
        errors++;
      end
      $display("case %0d: R=%0d bit period %0.2f core clocks, %0d frames in, %0d out, %0d gaps",
               number, ratio, real'(2 * half) / CorePeriod, frames, out_count, gaps_while);
      $display(
          "case %0d: take to output at most %0d core cycles, enable fall to the last output %0d",
          number, u_stop_chk.latency_max, drain_max);
      drain_max = 0;

      // stops with the index each reported, the outputs before it and its cycle
      stop_fd   = $fopen($sformatf("stops_%0d.txt", number), "w");
      foreach (u_stop_chk.stops[k]) begin
        $fwrite(stop_fd, "%0d %0d %0d\n", u_stop_chk.stops[k].index, u_stop_chk.stops[k].outputs,
                u_stop_chk.stops[k].cycle);
      end
      $fclose(stop_fd);
      if (busy_count > 0) begin
        $display(
            "case %0d: DDC under backlog took at most %0d core cycles per frame, mean %0.1f over %0d frames",
            number, busy_max, real'(busy_sum) / busy_count, busy_count);
      end
      busy_max = 0;
      busy_sum = 0;
      busy_count = 0;
      enable = 1'b0;
    end
    $fclose(fd);

    errors += u_stop_chk.errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
