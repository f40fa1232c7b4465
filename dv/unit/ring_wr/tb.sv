// Ring writer against the memory port model: layout, commit, protection, errors and stalls.
`timescale 1ps / 1ps

module tb;
  import eu_pkg::*;

  localparam int unsigned CorePeriod = 3000;
  localparam int unsigned RingLog2 = 7;
  localparam int unsigned RingFrames = 1 << RingLog2;
  localparam int unsigned MaxFrames = 4096;
  localparam addr_t RingBase = 40'h00_4000_0000;

  logic                    clk;
  logic                    rst_n;
  eu_mode_t                mode;
  logic                    bb_valid;
  eu_bb_frame_t            bb_frame;
  eu_mem_req_t             mem_req;
  eu_mem_rsp_t             mem_rsp;
  frame_idx_t              commit_ptr;
  logic                    protect_valid;
  frame_idx_t              protect_ptr;
  logic                    drop;
  frame_idx_t              drop_index;
  logic                    ring_error;

  int unsigned             errors;
  longint unsigned         cycle;
  int unsigned             next_frame;
  logic            [255:0] frame_data    [ MaxFrames];
  logic                    frame_written [ MaxFrames];  // every beat arrived with a good B
  logic                    frame_dropped [ MaxFrames];  // reported on drop_o
  int unsigned             drops;
  int                      slot_latest   [RingFrames];  // newest frame whose beat reached each slot
  int unsigned             b_errors_seen;
  int unsigned             error_pulses;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  eu_tb_watchdog #(.DefaultLimit(450_000)) u_watchdog (.clk_i(clk));

  // DUT AND MEMORY
  eu_ring_wr u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .mode_i         (mode),
      .bb_valid_i     (bb_valid),
      .bb_frame_i     (bb_frame),
      .mem_req_o      (mem_req),
      .mem_rsp_i      (mem_rsp),
      .commit_ptr_o   (commit_ptr),
      .protect_valid_i(protect_valid),
      .protect_ptr_i  (protect_ptr),
      .drop_o         (drop),
      .drop_index_o   (drop_index),
      .error_o        (ring_error)
  );

  eu_mem_req_t [0:0] port_req;
  eu_mem_rsp_t [0:0] port_rsp;

  assign port_req[0] = mem_req;
  assign mem_rsp     = port_rsp[0];

  eu_tb_mem_port #(
      .NumPorts  (1),
      .MinLatency(2),
      .MaxLatency(40)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(port_req),
      .mem_rsp_o(port_rsp)
  );

  // EXPECTED BEATS
  // Channel c of a frame goes to word c mod 4 of beat c / 4, I in the low half.
  function automatic data_t expected_beat(input int unsigned frame, input int unsigned beat);
    data_t value;
    for (int word = 0; word < 4; word++) begin
      logic [31:0] sample;
      sample = frame_data[frame][32*(4*beat+word)+:32];  // {re, im} as packed in cplx16_t
      value[32*word+:16] = sample[31:16];
      value[32*word+16+:16] = sample[15:0];
    end
    return value;
  endfunction

  // W AND B MONITOR
  // The frame index rides in channel 0 of every frame, so each beat names its frame.
  typedef struct {
    addr_t       addr;
    int unsigned beat;
    int          frames[8];
  } burst_rec_t;

  burst_rec_t aw_queue[$];
  burst_rec_t b_queue [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_req.aw_valid && mem_rsp.aw_ready) begin
        burst_rec_t rec;
        rec.addr = mem_req.aw_addr;
        rec.beat = 0;
        foreach (rec.frames[i]) rec.frames[i] = -1;
        if (mem_req.aw_len != 4'd15 || mem_req.aw_addr[7:0] != 8'd0) begin
          $display("ERROR: burst at %h with length %0d", mem_req.aw_addr, mem_req.aw_len + 1);
          errors++;
        end
        aw_queue.push_back(rec);
      end
      if (mem_req.w_valid && mem_rsp.w_ready) begin
        automatic addr_t addr = aw_queue[0].addr + addr_t'(16 * aw_queue[0].beat);
        automatic int unsigned slot = int'((addr - RingBase) >> 5);
        if (mem_req.w_strb != '0 && mem_req.w_strb != '1) begin
          $display("ERROR: partial strobe %h", mem_req.w_strb);
          errors++;
        end
        if (mem_req.w_strb == '1) begin
          automatic
          int unsigned
          frame = (aw_queue[0].beat % 2 == 0) ? mem_req.w_data[31:0]
                                         : aw_queue[0].frames[aw_queue[0].beat / 2];
          if (aw_queue[0].beat % 2 == 0) begin
            aw_queue[0].frames[aw_queue[0].beat/2] = frame;
          end
          if (int'(frame) > slot_latest[slot]) slot_latest[slot] = frame;
          if (frame >= next_frame || frame % RingFrames != slot) begin
            $display("ERROR: beat for frame %0d lands in slot %0d", frame, slot);
            errors++;
          end else if (mem_req.w_data != expected_beat(frame, aw_queue[0].beat % 2)) begin
            $display("ERROR: frame %0d beat %0d data differs", frame, aw_queue[0].beat % 2);
            errors++;
          end
          // whole bursts only, so a burst that reaches the claim is not written at all
          if (protect_valid && (frame | 7) >= protect_ptr + RingFrames) begin
            $display("ERROR: frame %0d written in a burst past the claim starting at %0d", frame,
                     protect_ptr);
            errors++;
          end
        end
        if (mem_req.w_last != (aw_queue[0].beat == 15)) begin
          $display("ERROR: w_last on beat %0d", aw_queue[0].beat);
          errors++;
        end
        aw_queue[0].beat++;
        if (aw_queue[0].beat == 16) b_queue.push_back(aw_queue.pop_front());
      end
      if (mem_rsp.b_valid && mem_req.b_ready) begin
        automatic burst_rec_t rec = b_queue.pop_front();
        if (mem_rsp.b_resp == AxiRespOkay) begin
          foreach (rec.frames[i]) if (rec.frames[i] >= 0) frame_written[rec.frames[i]] = 1'b1;
        end else begin
          b_errors_seen++;
        end
      end
      if (drop) begin
        drops++;
        if (drop_index % 8 != 0) begin
          $display("ERROR: drop index %0d not a burst start", drop_index);
          errors++;
        end
        for (int i = 0; i < 8; i++) frame_dropped[int'(drop_index)+i] = 1'b1;
      end
      if (ring_error) error_pulses++;
    end
  end

  // COMMIT CHECK
  // Every frame below the committed pointer is in memory with its B, or was reported dropped.
  // Without a claim a newer frame may already have replaced it, which only long latency allows.
  frame_idx_t last_commit;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_commit <= '0;
    end else if (commit_ptr != last_commit) begin
      if (commit_ptr < last_commit || commit_ptr > next_frame) begin
        $display("ERROR: committed pointer moved from %0d to %0d", last_commit, commit_ptr);
        errors++;
      end
      for (int f = int'(last_commit); f < int'(commit_ptr); f++) begin
        if (!frame_written[f] && !frame_dropped[f]) begin
          $display("ERROR: frame %0d committed before its B response", f);
          errors++;
        end else if (frame_written[f] && !frame_dropped[f] && slot_latest[f%RingFrames] == f) begin
          for (int beat = 0; beat < 2; beat++) begin
            if (u_mem.read_word(
                    RingBase + addr_t'(32 * (f % RingFrames) + 16 * beat)
                ) != expected_beat(
                    f, beat
                )) begin
              $display("ERROR: frame %0d beat %0d wrong in memory at commit", f, beat);
              errors++;
            end
          end
        end
      end
      last_commit <= commit_ptr;
    end
  end

  // FRAME SOURCE
  task automatic send_frames(input int unsigned count, input int unsigned gap_min,
                             input int unsigned gap_max);
    for (int unsigned n = 0; n < count; n++) begin
      logic [255:0] data;
      for (int w = 0; w < 8; w++) data[32*w+:32] = $urandom;
      data[31:16] = 16'(next_frame);
      data[15:0] = 16'(next_frame >> 16);
      frame_data[next_frame] = data;
      bb_valid        <= 1'b1;
      bb_frame.index  <= frame_idx_t'(next_frame);
      bb_frame.sample <= data;
      next_frame++;
      @(posedge clk);
      bb_valid <= 1'b0;
      repeat (gap_min + $urandom % (gap_max - gap_min + 1) - 1) @(posedge clk);
    end
  endtask

  task automatic wait_commit(input int unsigned target);
    int unsigned waited = 0;
    while (commit_ptr < target && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // PHASES
  initial begin
    int unsigned seed;
    int unsigned held;
    int unsigned drops_before;
    int unsigned limit_burst;

    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors        = 0;
    cycle         = 0;
    next_frame    = 0;
    drops         = 0;
    b_errors_seen = 0;
    error_pulses  = 0;
    foreach (frame_written[i]) frame_written[i] = 1'b0;
    foreach (frame_dropped[i]) frame_dropped[i] = 1'b0;
    foreach (slot_latest[i]) slot_latest[i] = -1;
    rst_n          = 1'b0;
    bb_valid       = 1'b0;
    bb_frame       = '0;
    protect_valid  = 1'b0;
    protect_ptr    = '0;
    mode           = '0;
    mode.ring_base = RingBase;
    mode.ring_log2 = 5'(RingLog2);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    // The writer leaves reset on the first edge after rst_ni rises (specification, Clocks and
    // resets), and its first cycle out of reset follows that edge.
    @(posedge clk);

    // plain streaming with random latency and backpressure, several wraps,
    // the first frame in the first cycle after reset
    send_frames(600, 16, 64);
    wait_commit(600);
    if (drops != 0) begin
      $display("ERROR: %0d drops without protection", drops);
      errors++;
    end
    $display("streaming: 600 frames, committed %0d, %0d drops", commit_ptr, drops);

    // long memory latency: bursts wait for B up to 1,500 cycles
    u_mem.set_timing(1200, 1500, 50, 80);
    send_frames(400, 30, 50);
    u_mem.set_timing(2, 40, 70, 80);
    wait_commit(1000);
    if (drops != 0) begin
      $display("ERROR: %0d drops under long latency", drops);
      errors++;
    end
    $display("latency 1200-1500 cycles, frames every 30-50 cycles: committed %0d, %0d drops",
             commit_ptr, drops);

    // a claim held 40 frames back: frames from claim + ring size on are dropped
    held          = next_frame - 40;
    protect_ptr   = frame_idx_t'(held);
    protect_valid = 1'b1;
    send_frames(300, 16, 40);
    wait_commit(next_frame - 8);
    if (drops == 0) begin
      $display("ERROR: no drops against a held claim");
      errors++;
    end
    for (int f = held; f < held + RingFrames; f++) begin
      if (!frame_written[f] || frame_dropped[f]) begin
        $display("ERROR: claimed frame %0d was not written", f);
        errors++;
      end
      for (int beat = 0; beat < 2; beat++) begin
        if (u_mem.read_word(
                RingBase + addr_t'(32 * (f % RingFrames) + 16 * beat)
            ) != expected_beat(
                f, beat
            )) begin
          $display("ERROR: claimed frame %0d overwritten", f);
          errors++;
        end
      end
    end
    for (int f = held + RingFrames; f < next_frame - 8; f++) begin
      if (!frame_dropped[f] || frame_written[f]) begin
        $display("ERROR: frame %0d past the claim not dropped", f);
        errors++;
      end
    end
    $display("claim held at %0d: %0d burst drops, committed %0d of %0d frames", held, drops,
             commit_ptr, next_frame);

    // the claim moves up and is then released
    protect_ptr = frame_idx_t'(next_frame - 20);
    send_frames(100, 16, 40);
    protect_valid = 1'b0;
    drops_before  = drops;
    send_frames(100, 16, 40);
    wait_commit(next_frame);
    if (drops != drops_before) begin
      $display("ERROR: drops after the claim was released");
      errors++;
    end

    // a claim off the burst grid: the burst that holds the limit is dropped whole
    held          = next_frame - 37;
    limit_burst   = (held + RingFrames) & ~7;
    protect_ptr   = frame_idx_t'(held);
    protect_valid = 1'b1;
    drops_before  = drops;
    send_frames(200, 16, 40);
    wait_commit(next_frame - 8);
    for (int f = held; f < limit_burst; f++) begin
      if (!frame_written[f] || frame_dropped[f]) begin
        $display("ERROR: frame %0d below the limit burst was not written", f);
        errors++;
      end
      for (int beat = 0; beat < 2; beat++) begin
        if (u_mem.read_word(
                RingBase + addr_t'(32 * (f % RingFrames) + 16 * beat)
            ) != expected_beat(
                f, beat
            )) begin
          $display("ERROR: claimed frame %0d overwritten", f);
          errors++;
        end
      end
    end
    for (int f = limit_burst; f < next_frame - 8; f++) begin
      if (!frame_dropped[f] || frame_written[f]) begin
        $display("ERROR: frame %0d from the limit burst on not dropped", f);
        errors++;
      end
    end
    protect_valid = 1'b0;
    send_frames(40, 16, 40);
    wait_commit(next_frame);
    $display("claim held at %0d, limit %0d: %0d burst drops from frame %0d", held,
             held + RingFrames, drops - drops_before, limit_burst);

    // B errors on one burst position of the ring
    u_mem.add_error_range(RingBase + 40'h100, RingBase + 40'h1ff, 2'b10);
    send_frames(300, 16, 40);
    u_mem.clear_error_ranges();
    send_frames(40, 16, 40);
    wait_commit(next_frame);
    if (b_errors_seen == 0 || error_pulses != b_errors_seen) begin
      $display("ERROR: %0d B errors seen, %0d error pulses", b_errors_seen, error_pulses);
      errors++;
    end
    $display("B errors: %0d responses, %0d error pulses, %0d burst drops in all", b_errors_seen,
             error_pulses, drops);
    if (commit_ptr != next_frame) begin
      $display("ERROR: committed pointer %0d, %0d frames sent", commit_ptr, next_frame);
      errors++;
    end

    // B latency far past what eight buffers cover: whole bursts are dropped, then it recovers
    drops_before = drops;
    u_mem.set_timing(3000, 3500, 70, 80);
    send_frames(300, 16, 20);
    u_mem.set_timing(2, 40, 70, 80);
    send_frames(100, 16, 40);
    wait_commit(next_frame);
    if (drops == drops_before || commit_ptr != next_frame) begin
      $display("ERROR: overload gave %0d drops, committed %0d of %0d", drops - drops_before,
               commit_ptr, next_frame);
      errors++;
    end
    $display("latency 3000-3500 cycles, frames every 16-20 cycles: %0d burst drops",
             drops - drops_before);

    // core reset with bursts in flight, memory reset with it, frames again from index 0
    fork
      send_frames(200, 16, 20);
      begin
        wait (next_frame >= 40);
        @(posedge clk iff (mem_req.aw_valid && mem_rsp.aw_ready));
        repeat (2) @(posedge clk);
      end
    join_any
    disable fork;
    bb_valid <= 1'b0;
    if (u_mem.total_outstanding() == 0) begin
      $display("ERROR: nothing in flight when the reset was applied");
      errors++;
    end
    rst_n <= 1'b0;
    @(posedge clk);
    aw_queue.delete();
    b_queue.delete();
    foreach (frame_written[i]) frame_written[i] = 1'b0;
    foreach (frame_dropped[i]) frame_dropped[i] = 1'b0;
    foreach (slot_latest[i]) slot_latest[i] = -1;
    next_frame = 0;
    drops      = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    send_frames(200, 16, 40);
    wait_commit(200);
    if (commit_ptr != 200 || drops != 0) begin
      $display("ERROR: after reset committed %0d of 200 frames with %0d drops", commit_ptr, drops);
      errors++;
    end
    $display("core reset in mid-traffic: %0d frames committed after it", commit_ptr);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
