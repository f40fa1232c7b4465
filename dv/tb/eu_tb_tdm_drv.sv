// ADC model that plays frames from a file, or from a link filled at run time, onto the TDM lines.
module eu_tb_tdm_drv #(
    parameter int unsigned NumLines     = 4,
    parameter int unsigned SlotsPerLine = 2,
    parameter int unsigned SlotBits     = 32,
    parameter int unsigned SampleBits   = 24
) (
    output logic                bclk_o,
    output logic                fsync_o,
    output logic [NumLines-1:0] data_o
);
  localparam int unsigned NumSamples = NumLines * SlotsPerLine;
  localparam int unsigned FrameBits = SlotsPerLine * SlotBits;

  typedef logic [SampleBits-1:0] sample_t;
  typedef sample_t [NumSamples-1:0] frame_t;

  // STATE
  frame_t frames[$];
  realtime half_period = 20.345ns;  // 24.576 MHz
  bit playing = 1'b0;
  bit fsync_early = 1'b0;  // sync on the last bit of the previous frame
  int fsync_shift = 0;  // bit clocks to move the next frame sync, 0 for none
  longint unsigned frames_sent = 0;  // frames taken from the file or the link
  longint unsigned frames_total = 0;  // frames put on the lines, idle ones included
  int unsigned next_frame = 0;
  bit live_mode = 1'b0;  // frames from the link instead of the file
  // The link is never null, because Verilator 5.052 emits uncompilable code for a method call on
  // a class handle that it has folded to a constant null.
  eu_tb_sig_pkg::eu_tb_frame_link live = new();

  // CONTROL
  task automatic load(input string path);
    int fd;
    int code;
    frame_t frame;
    sample_t word;
    frames.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "eu_tb_tdm_drv: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      code = 0;
      for (int s = 0; s < NumSamples; s++) begin
        code += $fscanf(fd, "%h", word);
        frame[s] = word;
      end
      if (code == NumSamples) frames.push_back(frame);
    end
    $fclose(fd);
    next_frame  = 0;
    frames_sent = 0;
  endtask

  // Takes frames from the link instead of the file from now on.
  task automatic attach(input eu_tb_sig_pkg::eu_tb_frame_link link);
    if (NumSamples != eu_tb_sig_pkg::NumHydrophones || SampleBits != eu_tb_sig_pkg::AdcBits) begin
      $fatal(1, "eu_tb_tdm_drv: run-time frames need 8 samples of 24 bits");
    end
    live = link;
    live_mode = 1'b1;
    frames_sent = 0;
  endtask

  task automatic set_rate(input realtime bit_period);
    half_period = bit_period / 2;
  endtask

  task automatic start();
    playing = 1'b1;
  endtask

  task automatic stop();
    playing = 1'b0;
  endtask

  task automatic shift_next_fsync(input int bits);
    fsync_shift = bits;
  endtask

  function automatic bit done();
    if (live_mode) return live.closed && live.frames.num() == 0;
    return next_frame >= frames.size();
  endfunction

  function automatic longint frames_left();
    if (live_mode) return live.planned - longint'(frames_sent);
    return longint'(frames.size()) - longint'(next_frame);
  endfunction

  task automatic wait_done();
    while (!done()) @(posedge bclk_o);
  endtask

  // BIT CLOCK
  /* verilator lint_off ZERODLY */
  // The half period is a variable so that tests can speed the bit clock up.
  initial begin
    bclk_o = 1'b0;
    forever begin
      #(half_period);
      bclk_o = ~bclk_o;
    end
  end
  /* verilator lint_on ZERODLY */

  // FRAMES
  // Data and frame sync change on the falling edge and are sampled on the rising one.
  // The sync is high during the first bit of slot 0 (the MSB of channel 0), or during
  // the bit before it with +tdm_fsync_early=1.
  initial begin
    frame_t  frame;
    sample_t sample;
    int      shift;
    int      slot;
    int      pos;
    fsync_o = 1'b0;
    data_o  = '0;
    void'($value$plusargs("tdm_fsync_early=%d", fsync_early));
    forever begin
      // The producer runs in zero time, so a blocking get only waits within this time step.
      if (playing && live_mode && !done()) begin
        eu_tb_sig_pkg::adc_frame_t pushed;
        live.frames.get(pushed);
        frame = pushed;
        frames_sent++;
      end else if (playing && !live_mode && next_frame < frames.size()) begin
        frame = frames[next_frame];
        next_frame++;
        frames_sent++;
      end else begin
        frame = '0;
      end
      shift = fsync_shift;
      fsync_shift = 0;
      if (shift > 0) begin
        repeat (shift) begin
          @(negedge bclk_o);
          fsync_o = 1'b0;
          data_o  = '0;
        end
      end
      for (int bit_index = 0; bit_index < FrameBits; bit_index++) begin
        slot = bit_index / SlotBits;
        pos  = SlotBits - 1 - (bit_index % SlotBits);
        if (shift < 0 && bit_index == FrameBits + shift) break;
        @(negedge bclk_o);
        fsync_o = fsync_early ? (bit_index == FrameBits - 1) : (bit_index == 0);
        for (int line = 0; line < NumLines; line++) begin
          sample = frame[line*SlotsPerLine+slot];
          data_o[line] = (pos >= SlotBits - SampleBits) ? sample[pos-(SlotBits-SampleBits)] : 1'b0;
        end
      end
      frames_total++;
    end
  end

endmodule
