// TDM framing, resets of each domain, FIFO overflow and channel health of the capture chain.
`timescale 1ps / 1ps

module tb;
  import eu_pkg::*;

  localparam int unsigned CorePeriod = 3000;
  localparam int unsigned DeadChan = 2;
  localparam int unsigned ClipChan = 5;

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
  eu_health_t             health;
  logic            [31:0] gap_count;

  int unsigned            bclk_half;
  int unsigned            errors;
  longint unsigned        cycle;
  int unsigned            frame_errs;
  int unsigned            gap_pulses;
  logic                   dead_active;

  // CLOCKS AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  initial begin
    bclk      = 1'b0;
    bclk_half = 6000;
    #1300;
    forever #(bclk_half) bclk = ~bclk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  eu_tb_watchdog #(.DefaultLimit(250_000)) u_watchdog (.clk_i(clk));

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
      .bb_skip_o      (),
      .bb_next_index_o(),
      .health_o       (health),
      .gap_count_o    (gap_count)
  );

  // EXPECTED FRAMES
  // Frames marked optional may be lost around an event, required ones must arrive in order.
  typedef struct {
    logic [7:0][23:0] samples;
    bit               required;
  } sent_t;

  sent_t       sent          [$];
  int unsigned received;
  int unsigned lost_required;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_ddc.accept) begin
      logic [191:0] got;
      got = u_dut.fifo_frame;
      while (sent.size() > 0 && sent[0].samples != got && !sent[0].required) begin
        void'(sent.pop_front());
      end
      if (sent.size() == 0 || sent[0].samples != got) begin
        $display("ERROR: frame %0d arrived out of order or corrupted at cycle %0d", received,
                 cycle);
        errors++;
      end else begin
        void'(sent.pop_front());
      end
      received++;
    end
    if (rst_n && health.frame_err) frame_errs++;
    if (rst_n && health.gap) gap_pulses++;
  end

  // BASEBAND INDEX
  // Indices run on without a gap, also across a disabled stretch.
  frame_idx_t next_index;

  always @(posedge clk) begin
    if (rst_n && bb_valid && !enable) begin
      $display("ERROR: baseband frame while capture is disabled");
      errors++;
    end
    if (!rst_n) begin
      next_index <= '0;
    end else if (bb_valid) begin
      if (bb_frame.index != next_index) begin
        $display("ERROR: baseband index %0d, expected %0d", bb_frame.index, next_index);
        errors++;
      end
      next_index <= next_index + 1;
    end
  end

  // TDM DRIVER
  function automatic logic [7:0][23:0] make_frame();
    logic [7:0][23:0] samples;
    for (int c = 0; c < 8; c++) samples[c] = 24'($signed($urandom % (1 << 23)) - (1 << 22));
    samples[DeadChan] = dead_active ? 24'd0 : 24'h012345;
    samples[ClipChan] = ($urandom % 2) ? 24'h7fffff : 24'h800000;
    return samples;
  endfunction

  // Drives the first bits of a frame; a complete frame is queued as expected.
  task automatic send_frame(input int unsigned bits, input bit required);
    logic [ 7:0][23:0] samples;
    logic [ 7:0]       junk;
    logic [31:0]       slot;
    samples = make_frame();
    for (int unsigned b = 0; b < bits; b++) begin
      @(negedge bclk);
      fsync = (b == 0);
      for (int line = 0; line < 4; line++) begin
        junk = 8'($urandom);
        slot = {samples[2*line+b/32], junk};
        tdm_data[line] = slot[31-(b%32)];
      end
    end
    if (bits == 64) begin
      sent_t entry;
      entry.samples  = samples;
      entry.required = required;
      sent.push_back(entry);
    end
  endtask

  task automatic send_frames(input int unsigned count);
    for (int unsigned n = 0; n < count; n++) send_frame(64, 1'b1);
  endtask

  task automatic idle_bits(input int unsigned count);
    for (int unsigned b = 0; b < count; b++) begin
      @(negedge bclk);
      fsync    = 1'b0;
      tdm_data = 4'($urandom);
    end
  endtask

  // The lines keep running while the chain drains, since silence is a late sync.
  task automatic wait_drain();
    send_frame(64, 1'b0);
    send_frame(64, 1'b0);
    if (sent.size() > 2 || (sent.size() > 0 && sent[0].required)) begin
      $display("ERROR: %0d frames still expected", sent.size());
      errors++;
    end
  endtask

  task automatic expect_counts(input string step, input int unsigned errs, input int unsigned gaps);
    if (frame_errs != errs || gap_count != gaps || gap_pulses != gaps) begin
      $display("ERROR: %s: %0d framing errors, %0d gap pulses, gap count %0d, expected %0d and %0d",
               step, frame_errs, gap_pulses, gap_count, errs, gaps);
      errors++;
    end else begin
      $display("%s: %0d framing errors, %0d gaps", step, frame_errs, gap_count);
    end
  endtask

  task automatic expect_health(input string step, input ch_mask_t dead, input ch_mask_t clip);
    if (health.dead != dead || health.clip != clip) begin
      $display("ERROR: %s: dead %b clip %b, expected %b and %b", step, health.dead, health.clip,
               dead, clip);
      errors++;
    end else begin
      $display("%s: dead %b clip %b", step, health.dead, health.clip);
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    frame_idx_t  held_index;

    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors           = 0;
    cycle            = 0;
    frame_errs       = 0;
    gap_pulses       = 0;
    received         = 0;
    dead_active      = 1'b1;
    rst_n            = 1'b0;
    tdm_rst_n        = 1'b0;
    enable           = 1'b1;
    fsync            = 1'b0;
    tdm_data         = '0;
    tbl_wr           = '0;
    mode             = '0;
    mode.cic_ratio   = 7'd1;
    mode.clip_level  = 24'h7f0000;
    mode.clip_limit  = 16'd10;
    mode.dead_floor  = 32'd1000;
    mode.health_log2 = 5'd5;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge bclk);
    tdm_rst_n = 1'b1;
    idle_bits(4);

    // steady traffic over two health windows
    send_frames(80);
    wait_drain();
    expect_counts("steady", 0, 0);
    expect_health("health, channel 2 silent and 5 at full scale", ch_mask_t'(1 << DeadChan),
                  ch_mask_t'(1 << ClipChan));

    // early sync: 20 bits of a frame, then a new frame
    send_frames(4);
    send_frame(20, 1'b0);
    send_frames(10);
    wait_drain();
    expect_counts("early frame sync", 1, 1);

    // late sync: five idle bits after a complete frame
    send_frames(4);
    idle_bits(5);
    send_frames(10);
    wait_drain();
    expect_counts("late frame sync", 2, 2);

    // TDM reset alone in mid-frame, then a sync on the first bit clock out of reset
    send_frames(4);
    send_frame(10, 1'b0);
    @(negedge bclk);
    tdm_rst_n = 1'b0;
    idle_bits(8);
    @(negedge bclk);
    tdm_rst_n = 1'b1;
    fsync     = 1'b0;
    idle_bits(1);
    send_frames(10);
    wait_drain();
    expect_counts("TDM reset", 2, 3);
    dead_active = 1'b0;
    send_frames(40);
    wait_drain();
    expect_health("health after channel 2 recovers", '0, ch_mask_t'(1 << ClipChan));

    // capture disabled for ten frames: nothing comes out and the index holds
    send_frames(4);
    wait_drain();
    held_index = next_index;
    enable     = 1'b0;
    for (int n = 0; n < 10; n++) send_frame(64, 1'b0);
    if (next_index != held_index) begin
      $display("ERROR: index moved from %0d to %0d while disabled", held_index, next_index);
      errors++;
    end
    enable = 1'b1;
    send_frames(10);
    wait_drain();
    if (next_index <= held_index) begin
      $display("ERROR: no baseband frames after capture was enabled again");
      errors++;
    end
    expect_counts("capture disabled and enabled", 2, 3);

    // core reset alone in mid-frame, the next sync on the first bit clock out of reset
    send_frames(4);
    fork
      send_frame(64, 1'b0);
      begin
        repeat (10) @(negedge bclk);
        rst_n      = 1'b0;
        frame_errs = 0;
        gap_pulses = 0;
        repeat (53) @(negedge bclk);
        rst_n = 1'b1;
      end
    join
    send_frames(12);
    wait_drain();
    expect_counts("core reset", 0, 0);
    if (next_index == 0) begin
      $display("ERROR: no baseband frames after the core reset");
      errors++;
    end
    expect_health("health cleared by core reset", '0, '0);

    // bit clock too fast for the DDC: the FIFO overflows, framing stays intact
    bclk_half = 500;
    for (int n = 0; n < 80; n++) send_frame(64, 1'b0);
    bclk_half = 6000;
    send_frames(10);
    wait_drain();
    if (gap_count == 0 || gap_pulses != gap_count || frame_errs != 0) begin
      $display("ERROR: overflow gave %0d gaps, %0d pulses, %0d framing errors", gap_count,
               gap_pulses, frame_errs);
      errors++;
    end else begin
      $display("overflow: %0d gaps, no framing errors", gap_count);
    end
    $display("%0d frames received in all", received);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
