// DDC bit-exactness and throughput test of the capture chain.
`timescale 1ps / 1ps

module tb;
  import eu_pkg::*;

  localparam int unsigned CorePeriod = 3000;
  localparam int unsigned MaxFrames = 4096;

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
  logic                   bb_pending;
  eu_health_t             health;
  logic            [31:0] gap_count;

  int unsigned            bclk_half;
  int unsigned            errors;
  longint unsigned        cycle;
  int                     out_fd;
  int unsigned            out_count;
  logic                   driving;

  logic            [31:0] slot_word  [MaxFrames*8];
  logic            [17:0] taps       [         32];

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
      .tdm_bclk_i  (bclk),
      .tdm_rst_ni  (tdm_rst_n),
      .tdm_fsync_i (fsync),
      .tdm_data_i  (tdm_data),
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .enable_i    (enable),
      .mode_i      (mode),
      .tbl_wr_i    (tbl_wr),
      .bb_valid_o  (bb_valid),
      .bb_frame_o  (bb_frame),
      .bb_pending_o(bb_pending),
      .health_o    (health),
      .gap_count_o (gap_count)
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
  int          gap_start;
  int          gap_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      popped <= 0;
    end else if (u_dut.u_ddc.frame_pop_o) begin
      popped <= popped + 1;
    end
  end

  // With fall below 0, enable falls well after the last frame before the gap and well before the
  // first frame of the gap arrives. Otherwise it falls fall cycles after the FIR of that last
  // frame starts, and a gap of no frames is a dip that ends 80 cycles after that start.
  int          fall;
  int unsigned outputs_at_start;

  task automatic steer_enable();
    if (discard > 0) begin
      wait (popped == discard);
      @(negedge clk);
      enable = 1'b1;
    end
    if (gap_end > gap_start || fall >= 0) begin
      wait (popped == gap_start);
      if (fall < 0) begin
        repeat (200) @(negedge clk);
      end else begin
        do @(negedge clk); while (!u_dut.u_ddc.fir_start);
        outputs_at_start = out_count;
        repeat (fall) @(negedge clk);
        if (out_count != outputs_at_start) begin
          $display("ERROR: output of frame %0d left before the enable fell", gap_start - 1);
          errors++;
        end
      end
      if (popped != gap_start) begin
        $display("ERROR: frame %0d arrived before the enable fell", gap_start);
        errors++;
      end
      enable = 1'b0;
      if (gap_end > gap_start) begin
        wait (popped == gap_end);
        @(negedge clk);
      end else begin
        repeat (80 - fall) @(negedge clk);
        if (popped != gap_start) begin
          $display("ERROR: a frame arrived during the enable dip");
          errors++;
        end
      end
      enable = 1'b1;
    end
  endtask

  // OUTPUTS DUE
  // Frame n from the core reset, discarded frames included, owes one output when it is taken and
  // n mod 2R is 2R - 1. The pending level must be high from the cycle after such a take through
  // the cycle of its output, and low otherwise.
  longint unsigned take_cycle                                                          [$];
  int unsigned     due_max;  // take to output, core cycles
  int unsigned     drain_max;  // enable fall to the last output before it, core cycles
  longint unsigned fall_cycle;
  logic            enable_q;

  always @(posedge clk) begin
    int unsigned two_r;
    two_r = 2 * ((mode.cic_ratio == 0) ? 1 : int'(mode.cic_ratio));
    enable_q <= enable;
    if (!rst_n) begin
      take_cycle.delete();
    end else begin
      if (bb_pending !== (take_cycle.size() != 0)) begin
        $display("ERROR: pending %b with %0d outputs due at cycle %0d", bb_pending,
                 take_cycle.size(), cycle);
        errors++;
      end
      if (enable_q && !enable) fall_cycle = cycle;
      if (bb_valid) begin
        if (take_cycle.size() == 0) begin
          $display("ERROR: output with no taken frame due at cycle %0d", cycle);
          errors++;
        end else begin
          if (cycle - take_cycle[0] > due_max) due_max = int'(cycle - take_cycle[0]);
          if (!enable && take_cycle[0] < fall_cycle && cycle - fall_cycle > drain_max)
            drain_max = int'(cycle - fall_cycle);
          void'(take_cycle.pop_front());
        end
      end
      if (u_dut.u_ddc.accept && popped % two_r == two_r - 1) take_cycle.push_back(cycle);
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

    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors     = 0;
    driving    = 1'b0;
    cycle      = 0;
    busy_max   = 0;
    busy_sum   = 0;
    busy_count = 0;
    due_max    = 0;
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
          "%d %d %h %d %d %d %h %d %d %d %d %d %d",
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
          gap_start,
          gap_end,
          fall
      ));
      change_word  = new_word;
      change_ratio = 7'(new_ratio);
      $readmemh($sformatf("taps_%0d.hex", number), taps);
      $readmemh($sformatf("adc_%0d.hex", number), slot_word, 0, frames * 8 - 1);
      out_fd           = $fopen($sformatf("out_%0d.txt", number), "w");
      out_count        = 0;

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
          number, due_max, drain_max);
      due_max   = 0;
      drain_max = 0;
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

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
