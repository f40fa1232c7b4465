// The eu_ring_wr proof properties in simulation, with a protection pointer that moves as the
// claims move it.
module tb;
  import eu_pkg::*;

  localparam int unsigned RingLog2 = 7;
  localparam int unsigned RingFrames = 1 << RingLog2;
  localparam int unsigned Slots = 2 ** $clog2(2 * EuCfgDefault.MemOutstanding);
  localparam int unsigned Cycles = 200_000;
  localparam addr_t RingBase = 40'h00_4000_0000;
  localparam longint unsigned ReportCycles = 20_000;  // a dropped burst is reported by then

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  eu_mode_t              mode;
  logic                  bb_valid;
  eu_bb_frame_t          bb_frame;
  eu_mem_req_t           mem_req;
  eu_mem_rsp_t           mem_rsp;
  eu_mem_req_t     [0:0] port_req;
  eu_mem_rsp_t     [0:0] port_rsp;
  frame_idx_t            commit_ptr;
  logic                  protect_valid;
  frame_idx_t            protect_ptr;
  logic                  drop;
  frame_idx_t            drop_index;
  logic                  ring_error;
  int                    seed = 1;
  longint unsigned       cycle = 0;
  longint unsigned       next_frame = 0;
  int unsigned           aw_claimed = 0;
  int unsigned           aw_tight = 0;
  int unsigned           aw_past_limit = 0;
  int unsigned           aw_caught = 0;
  int unsigned           caught_past_limit = 0;
  int unsigned           voided = 0;
  int unsigned           unreported = 0;
  int unsigned           drops = 0;
  int unsigned           rises = 0;
  int unsigned           errors = 0;

  always #5 clk = !clk;

  eu_tb_watchdog #(.DefaultLimit(2 * Cycles)) u_watchdog (.clk_i(clk));

  eu_ring_wr dut (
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

  assign port_req[0] = mem_req;
  assign mem_rsp     = port_rsp[0];

  eu_tb_mem_port #(
      .NumPorts  (1),
      .MinLatency(2),
      .MaxLatency(60)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(port_req),
      .mem_rsp_o(port_rsp)
  );

  eu_ring_wr_props #(
      .Slots(Slots)
  ) u_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ring_base_i    (mode.ring_base),
      .ring_log2_i    (mode.ring_log2),
      .protect_valid_i(protect_valid),
      .protect_ptr_i  (protect_ptr),
      .aw_valid_i     (mem_req.aw_valid),
      .aw_pending_i   (dut.aw_pending_q),
      .aw_ready_i     (mem_rsp.aw_ready),
      .aw_addr_i      (mem_req.aw_addr),
      .aw_burst_i     (dut.feeding_burst_q),
      .compare_i      (dut.check_state_q == 2'd2),    // CheckCompare
      .decide_i       (dut.check_state_q == 2'd3),    // CheckDecide
      .limit_q_i      (dut.limit_q),
      .limit_valid_q_i(dut.limit_valid_q),
      .refused_q_i    (dut.refused_q),
      .burst_addr_q_i (dut.burst_addr_q),
      .compare_burst_i(dut.burst_q[dut.check_slot]),
      .push_i         (dut.check_push),
      .pop_i          (dut.issue_pop)
  );

  // FRAMES
  // Frames in index order, at least two cycles apart and five on average.
  initial begin
    bb_valid = 1'b0;
    bb_frame = '0;
  end

  // The frames follow the writer's own reset, which is released one edge after rst_n, as the
  // capture's frames do in the block.
  always @(negedge clk) begin
    // the writer takes a burst only from its first frame, so a reset restarts on a burst
    if (!dut.rst_n) next_frame = (next_frame + 7) & ~longint'(7);
    if (bb_valid || !dut.rst_n || $urandom_range(3) != 0) begin
      bb_valid = 1'b0;
    end else begin
      bb_valid = 1'b1;
      bb_frame.index = frame_idx_t'(next_frame);
      for (int c = 0; c < NumCh; c++) bb_frame.sample[c] = cplx16_t'($urandom);
      next_frame++;
    end
  end

  // PROTECTION POINTER
  // While a claim is held the pointer only creeps up, toward a lag behind the writer that is
  // drawn anew now and then, so bursts meet the limit from both sides. A new claim lands from 48
  // frames below to 24 frames above the oldest frame the ring still holds, so some bursts
  // already decided without a claim fall past it.
  int lag = 0;

  function automatic frame_idx_t near_limit(input int offset);
    longint value = longint'(next_frame) - longint'(RingFrames) + longint'(offset);
    return frame_idx_t'((value < 0) ? 0 : value);
  endfunction

  always @(negedge clk) begin
    if ($urandom_range(299) == 0) lag = int'($urandom_range(56)) - 40;
    if (!rst_n) begin
      protect_valid = 1'b0;
    end else if (protect_valid) begin
      if ($urandom_range(999) < 3) begin
        protect_valid = 1'b0;
      end else if ($urandom_range(99) < 25 && protect_ptr < near_limit(lag)) begin
        protect_ptr = protect_ptr + frame_idx_t'($urandom_range(1, 2));
      end
    end else if ($urandom_range(99) < 2) begin
      protect_valid = 1'b1;
      protect_ptr   = near_limit(int'($urandom_range(72)) - 48);
    end
  end

  // ACTIVITY
  // Every burst voided at the AW, or issued past a claim that appeared under its AW, must come
  // back as a drop report. The burst is taken from the AW address and the newest frame.
  logic aw_fire;
  logic [FrameIdxWidth:0] aw_last;
  logic protect_valid_q = 1'b0;
  longint unsigned owed_drop[longint unsigned];  // first frame, cycle owed

  assign aw_fire = mem_req.aw_valid && mem_rsp.aw_ready;
  assign aw_last = u_props.aw_last;

  function automatic longint unsigned burst_of(input addr_t addr);
    longint unsigned slot = longint'((addr - RingBase) >> 8);
    longint unsigned newest = (next_frame - 1) >> 3;
    return newest - ((newest - slot) % (RingFrames / 8));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    protect_valid_q <= protect_valid;
    // a reset may discard only the reports still owed
    if (!rst_n) begin
      foreach (owed_drop[first]) if (owed_drop[first] + ReportCycles < cycle) unreported++;
      owed_drop.delete();
    end
    if (rst_n) begin
      if (aw_fire && protect_valid && !u_props.aw_caught) begin
        aw_claimed++;
        if (u_props.limit - aw_last <= (FrameIdxWidth + 1)'(8)) aw_tight++;
        if (aw_last >= u_props.limit) aw_past_limit++;
      end
      if (aw_fire && protect_valid && u_props.aw_caught) begin
        aw_caught++;
        if (aw_last >= u_props.limit) begin
          caught_past_limit++;
          owed_drop[burst_of(mem_req.aw_addr)*8] = cycle;
        end
      end
      if (dut.gate_refuse) begin
        voided++;
        owed_drop[burst_of(dut.aw_addr_q)*8] = cycle;
      end
      if (drop) begin
        drops++;
        if (owed_drop.exists(64'(drop_index))) owed_drop.delete(64'(drop_index));
      end
      if (protect_valid && !protect_valid_q) rises++;
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    protect_ptr    = '0;
    mode           = '0;
    mode.ring_base = RingBase;
    mode.ring_log2 = 5'(RingLog2);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Reset under traffic, then the frames go on from where they were.
    repeat (Cycles / 2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);

    foreach (owed_drop[first]) if (owed_drop[first] + ReportCycles < cycle) unreported++;
    $display("%0d frames, %0d AWs under a claim, %0d within 8 frames of the limit, %0d past it",
             next_frame, aw_claimed, aw_tight, aw_past_limit);
    $display("%0d claims appeared, %0d bursts dropped, %0d voided at the AW", rises, drops, voided);
    $display("%0d AWs already shown when a claim appeared (%0d past its limit)", aw_caught,
             caught_past_limit);
    $display("%0d voided or caught bursts past the limit not reported dropped", unreported);
    if (aw_claimed < 500) begin
      $display("ERROR: only %0d AWs under a held claim", aw_claimed);
      errors++;
    end
    if (aw_tight < 20) begin
      $display("ERROR: only %0d AWs close to the limit", aw_tight);
      errors++;
    end
    if (rises < 20 || drops < 50) begin
      $display("ERROR: only %0d claims and %0d drops", rises, drops);
      errors++;
    end
    if (voided < 10) begin
      $display("ERROR: only %0d bursts voided at the AW", voided);
      errors++;
    end
    if (aw_past_limit != 0 || unreported != 0) begin
      $display("ERROR: %0d AWs past the limit, %0d drops not reported", aw_past_limit, unreported);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
