`timescale 1ns / 1ps

module ring_wr_tb;
  import eu_pkg::*;
  `include "gate_common.svh"

  localparam int unsigned Bursts = 3;
  localparam logic [39:0] RingBase = 40'h00_0010_0000;

  eu_mode_t     mode;
  logic         bb_valid;
  eu_bb_frame_t bb_frame;
  eu_mem_req_t  mem_req;
  eu_mem_rsp_t  mem_rsp;
  frame_idx_t   commit_ptr;
  logic         drop;
  frame_idx_t   drop_index;
  logic         error;

  eu_ring_wr dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .mode_i         (mode),
      .bb_valid_i     (bb_valid),
      .bb_frame_i     (bb_frame),
      .mem_req_o      (mem_req),
      .mem_rsp_i      (mem_rsp),
      .commit_ptr_o   (commit_ptr),
      .protect_valid_i(1'b0),
      .protect_ptr_i  ('0),
      .drop_o         (drop),
      .drop_index_o   (drop_index),
      .error_o        (error)
  );

  // CHECKS
  task automatic check_outputs();
    if (in_reset) begin
      `GATE_RESET(mem_req.aw_valid)
      `GATE_RESET(mem_req.w_valid)
      `GATE_RESET(mem_req.ar_valid)
      `GATE_RESET(drop)
      `GATE_RESET(error)
    end
    `GATE_KNOWN(mem_req.aw_valid)
    `GATE_KNOWN(mem_req.w_valid)
    `GATE_KNOWN(mem_req.ar_valid)
    `GATE_KNOWN(mem_req.b_ready)
    `GATE_KNOWN(mem_req.r_ready)
    `GATE_KNOWN(drop)
    `GATE_KNOWN(error)
    `GATE_KNOWN(commit_ptr)
    `GATE_KNOWN_IF(mem_req.aw_valid, {mem_req.aw_addr, mem_req.aw_len})
    `GATE_KNOWN_IF(mem_req.w_valid, {mem_req.w_data, mem_req.w_strb, mem_req.w_last})
    `GATE_KNOWN_IF(mem_req.ar_valid, {mem_req.ar_addr, mem_req.ar_len})
    `GATE_KNOWN_IF(drop, drop_index)
  endtask

  // FRAMES
  // Channel c of frame f carries I = 16 f + c and Q its complement, so every beat is distinct.
  function automatic eu_bb_frame_t frame_of(input int unsigned index);
    eu_bb_frame_t frame;
    logic [NumCh*32-1:0] samples;  // Icarus takes no variable index into the struct's array
    for (int c = 0; c < NumCh; c++) begin
      samples[32*c+16+:16] = 16'(16 * index + c);
      samples[32*c+:16] = ~16'(16 * index + c);
    end
    frame.index  = frame_idx_t'(index);
    frame.sample = samples;
    return frame;
  endfunction

  // A beat holds four channels of the frame, I in the low half of each word.
  function automatic data_t beat_of(input int unsigned index, input int unsigned half);
    data_t beat;
    for (int c = 0; c < 4; c++) begin
      beat[32*c+:16]    = 16'(16 * index + 4 * half + c);
      beat[32*c+16+:16] = ~16'(16 * index + 4 * half + c);
    end
    return beat;
  endfunction

  // MEMORY
  // Takes every AW and W beat at once and answers each burst with OKAY three cycles after its
  // last beat.
  int unsigned aw_count = 0;
  int unsigned w_count = 0;
  int unsigned b_due[$];

  always @(negedge clk) begin
    if (!in_reset) begin
      if (mem_req.aw_valid && mem_rsp.aw_ready) begin
        `GATE_EQUAL(mem_req.aw_addr, RingBase + 40'(256 * aw_count))
        `GATE_EQUAL(mem_req.aw_len, 4'd15)
        aw_count++;
      end
      if (mem_req.w_valid && mem_rsp.w_ready) begin
        `GATE_EQUAL(mem_req.w_data, beat_of(w_count / 2, w_count % 2))
        `GATE_EQUAL(mem_req.w_strb, '1)
        `GATE_EQUAL(mem_req.w_last, w_count % 16 == 15)
        if (w_count % 16 == 15) b_due.push_back(cycle + 3);
        w_count++;
      end
      if (mem_rsp.b_valid && mem_req.b_ready) void'(b_due.pop_front());
    end
  end

  always @(posedge clk) begin
    #(Period / 8);
    mem_rsp.b_valid = !in_reset && b_due.size() != 0 && b_due[0] <= cycle;
  end

  // STIMULUS
  initial begin
    mode             = '0;
    mode.ring_base   = RingBase;
    mode.ring_log2   = 5'd7;
    mem_rsp          = '0;
    mem_rsp.b_resp   = AxiRespOkay;

    // Frames and every ready are offered through the reset.
    bb_valid         = 1'b1;
    bb_frame         = frame_of(0);
    mem_rsp.aw_ready = 1'b1;
    mem_rsp.w_ready  = 1'b1;
    mem_rsp.ar_ready = 1'b1;
    fork
      reset_sequence(1);
      begin
        wait (released);
        bb_valid = 1'b0;
      end
    join

    repeat (64) @(posedge clk);
    for (int f = 0; f < 8 * Bursts; f++) begin
      next_cycle();
      bb_valid = 1'b1;
      bb_frame = frame_of(f);
      next_cycle();
      bb_valid = 1'b0;
      repeat (2) next_cycle();
    end
    `GATE_WAIT(commit_ptr == frame_idx_t'(8 * Bursts), 500)
    repeat (64) @(posedge clk);

    `GATE_EQUAL(aw_count, Bursts)
    `GATE_EQUAL(w_count, 16 * Bursts)
    `GATE_EQUAL(commit_ptr, frame_idx_t'(8 * Bursts))
    finish("eu_ring_wr");
  end

endmodule
