// The pass on the resampler's own span reads from a ring in the memory model.
module tb;
  import eu_pkg::*;

  localparam int unsigned CorePeriod = 3000;
  localparam int unsigned MaxFrames = 1 << 14;
  localparam int unsigned ProtoWords = 65 * 64;
  localparam int unsigned RefDepth = 4096;
  localparam int unsigned RingLog2 = 14;
  localparam addr_t RingBase = 40'h10_0000_0000;
  localparam addr_t ScratchBase = 40'h20_0004_0000;

  // CASE SETTINGS
  int unsigned len_pre;
  int unsigned len_post;
  int unsigned win;
  int unsigned chan_mask;
  int unsigned pre_bank;
  int unsigned post_bank;
  logic [55:0] t_pre;
  logic [55:0] t_post;
  logic [35:0] ratio;
  logic [31:0] cd_step;
  int unsigned taps;
  longint unsigned ring_first;
  int unsigned ring_count;
  int unsigned rs_bank;
  longint unsigned scratch_bytes;  // from the layout formula, not from the design

  logic [255:0] ring_data[MaxFrames];
  logic [17:0] proto[ProtoWords];
  logic [15:0] ref_table[4*RefDepth];

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  eu_job_t job;
  eu_tbl_wr_t tbl_wr;
  frame_idx_t commit_ptr;
  logic start_valid;
  logic start_ready;
  logic rsp_valid;
  eu_refine_rsp_t rsp;
  logic busy;
  logic span_valid;
  logic span_ready;
  eu_rs_span_t span;
  logic point_valid;
  logic point_ready;
  eu_rs_point_t point;
  logic span_done;
  logic span_error;
  eu_ref_rd_req_t ref_req;
  eu_ref_rd_rsp_t ref_rsp;
  eu_mem_req_t [3:0] port_req;  // resampler read and write, pass read and write
  eu_mem_rsp_t [3:0] port_rsp;
  eu_fft_req_t fft_req;
  eu_fft_rsp_t fft_rsp;
  eu_fft_rsp_t fft_b_rsp;
  logic done_valid;
  eu_blk_done_t done;

  int unsigned errors;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  eu_tb_watchdog #(.DefaultLimit(200_000)) u_watchdog (.clk_i(clk));

  eu_resampler u_rs (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .abort_i      (1'b0),
      .tbl_wr_i     (tbl_wr),
      .commit_ptr_i (commit_ptr),
      .cmd_valid_i  (1'b0),
      .cmd_ready_o  (),
      .cmd_i        ('0),
      .done_valid_o (done_valid),
      .done_o       (done),
      .span_valid_i (span_valid),
      .span_ready_o (span_ready),
      .span_i       (span),
      .point_valid_o(point_valid),
      .point_ready_i(point_ready),
      .point_o      (point),
      .span_done_o  (span_done),
      .span_error_o (span_error),
      .rd_req_o     (port_req[0]),
      .rd_rsp_i     (port_rsp[0]),
      .wr_req_o     (port_req[1]),
      .wr_rsp_i     (port_rsp[1])
  );

  eu_dop_refine u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .abort_i      (1'b0),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .busy_o       (busy),
      .span_valid_o (span_valid),
      .span_ready_i (span_ready),
      .span_o       (span),
      .point_valid_i(point_valid),
      .point_ready_o(point_ready),
      .point_i      (point),
      .span_done_i  (span_done),
      .span_error_i (span_error),
      .ref_req_o    (ref_req),
      .ref_rsp_i    (ref_rsp),
      .fft_req_o    (fft_req),
      .fft_rsp_i    (fft_rsp),
      .rd_req_o     (port_req[2]),
      .rd_rsp_i     (port_rsp[2]),
      .wr_req_o     (port_req[3]),
      .wr_rsp_i     (port_rsp[3])
  );

  eu_fft u_fft (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .a_req_i(fft_req),
      .a_rsp_o(fft_rsp),
      .b_req_i('0),
      .b_rsp_o(fft_b_rsp)
  );

  eu_tb_mem_port #(
      .NumPorts(4)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(port_req),
      .mem_rsp_o(port_rsp)
  );

  // CASE FILES
  task automatic read_case();
    int fd;
    int count;
    fd = $fopen("cfg.txt", "r");
    if (fd == 0) $fatal(1, "cfg.txt missing");
    count =
        $fscanf(fd, "%d %d %d %h %d %d", len_pre, len_post, win, chan_mask, pre_bank, post_bank);
    count += $fscanf(fd, "%h %h %h %h", t_pre, t_post, ratio, cd_step);
    count += $fscanf(fd, "%d %d %d %d", taps, ring_first, ring_count, rs_bank);
    count += $fscanf(fd, "%d", scratch_bytes);
    if (count != 15) $fatal(1, "cfg.txt has %0d of 15 fields", count);
    $fclose(fd);
    if (ring_count > MaxFrames) $fatal(1, "ring preload too long");
    $readmemh("ring.hex", ring_data, 0, ring_count - 1);
    $readmemh("proto.hex", proto);
    $readmemh("ref.hex", ref_table);
  endtask

  task automatic load_memories();
    for (int unsigned f = 0; f < ring_count; f++) begin
      automatic longint unsigned frame = ring_first + f;
      automatic addr_t addr = RingBase + addr_t'((frame & ((64'd1 << RingLog2) - 1)) << 5);
      u_mem.write_word(addr, ring_data[f][127:0]);
      u_mem.write_word(addr + 40'd16, ring_data[f][255:128]);
    end
    for (int word = 0; word < int'(ProtoWords); word++) begin
      @(negedge clk);
      tbl_wr.valid    = 1'b1;
      tbl_wr.table_id = TblRsProto;
      tbl_wr.bank     = 1'(rs_bank);
      tbl_wr.addr     = 14'(word);
      tbl_wr.data     = 32'(proto[word]);
    end
    @(negedge clk);
    tbl_wr = '0;
  endtask

  // REFERENCE PORT
  logic [15:0] ref_pipe_data  [2];
  logic        ref_pipe_valid [2];
  logic        ref_ready_roll;

  always @(posedge clk) ref_ready_roll <= ($urandom % 100) < 50;

  always_comb begin
    ref_rsp       = '0;
    ref_rsp.ready = ref_req.valid && ref_ready_roll;
    ref_rsp.valid = ref_pipe_valid[1];
    ref_rsp.re    = ref_pipe_data[1][7:0];
    ref_rsp.im    = ref_pipe_data[1][15:8];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_pipe_valid[0] <= 1'b0;
      ref_pipe_valid[1] <= 1'b0;
    end else begin
      ref_pipe_valid[0] <= ref_rsp.ready;
      ref_pipe_data[0]  <= ref_table[{ref_req.post, ref_req.bank, ref_req.addr}];
      ref_pipe_valid[1] <= ref_pipe_valid[0];
      ref_pipe_data[1]  <= ref_pipe_data[0];
    end
  end

  // MONITORS
  int          profile_fd;
  int          grid_fd;
  int unsigned spans_done;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_profile.u_sum.word_valid_q) begin
      $fdisplay(profile_fd, "%0d %0d %0d %0d", u_dut.u_profile.u_sum.word_post_q,
                u_dut.u_profile.u_sum.word_index_q, u_dut.u_profile.u_sum.word_q[30:24],
                u_dut.u_profile.u_sum.word_q[23:0]);
    end
    if (rst_n && u_dut.u_fine.grid_valid_o) begin
      $fdisplay(grid_fd, "%0d %0d", u_dut.u_seq.post_q, u_dut.u_fine.grid_power_o);
    end
    if (rst_n && span_done) begin
      spans_done++;
      if (span_error) begin
        $display("ERROR: span %0d reports an AXI error", spans_done);
        errors++;
      end
    end
    if (rst_n && done_valid) begin
      $display("ERROR: the resampler finished a block during the pass");
      errors++;
    end
    for (int port = 1; port < 4; port++) begin
      if (rst_n && port_req[port].aw_valid && port_rsp[port].aw_ready) begin
        check_scratch(port_req[port].aw_addr, port_req[port].aw_len, "write");
      end
      if (rst_n && port_req[port].ar_valid && port_rsp[port].ar_ready) begin
        check_scratch(port_req[port].ar_addr, port_req[port].ar_len, "read");
      end
    end
  end

  // SCRATCH BOUNDS
  // The resampler's span writes and the pass's own traffic must stay inside the area that the
  // layout gives the mode.
  function automatic void check_scratch(input addr_t addr, input logic [3:0] len,
                                        input string what);
    longint unsigned bytes = 16 * (longint'(len) + 1);
    if (addr < ScratchBase || 64'(addr) + bytes > 64'(ScratchBase) + scratch_bytes) begin
      $display("ERROR: scratch %s of %0d bytes at %h outside %h + %0d", what, bytes, addr,
               ScratchBase, scratch_bytes);
      errors++;
    end
  endfunction

  // SEQUENCE
  initial begin
    int              fd;
    longint unsigned start_cycle;
    errors      = 0;
    spans_done  = 0;
    rst_n       = 1'b0;
    tbl_wr      = '0;
    start_valid = 1'b0;
    read_case();

    job                    = '0;
    job.t_pre              = t_pre;
    job.t_post             = t_post;
    job.ratio              = ratio;
    job.cd_step_in         = cd_step;
    job.chan_mask          = 8'(chan_mask);
    job.mode.pre_len       = 13'(len_pre);
    job.mode.post_len      = 13'(len_post);
    job.mode.pre_bank      = 1'(pre_bank);
    job.mode.post_bank     = 1'(post_bank);
    job.mode.refine_enable = 1'b1;
    job.mode.refine_win    = 12'(win);
    job.mode.rs_taps       = 7'(taps);
    job.mode.rs_bank       = 1'(rs_bank);
    job.mode.ring_base     = RingBase;
    job.mode.ring_log2     = 5'(RingLog2);
    job.scratch_base       = ScratchBase;
    commit_ptr             = frame_idx_t'(ring_first + ring_count);
    profile_fd             = $fopen("profile.txt", "w");
    grid_fd                = $fopen("grid.txt", "w");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    load_memories();

    @(negedge clk);
    start_valid = 1'b1;
    @(posedge clk iff start_ready);
    start_cycle = cycle;
    @(negedge clk);
    start_valid = 1'b0;
    @(posedge clk iff rsp_valid);
    $display("pass: status %0d, %0d cycles, %0d spans, %0d ring reads", rsp.status,
             cycle - start_cycle, spans_done, u_mem.rd_bursts);

    fd = $fopen("result.txt", "w");
    $fdisplay(fd, "first_status 0");
    $fdisplay(fd, "status %0d", rsp.status);
    $fdisplay(fd, "t_pre %0d", rsp.t_pre);
    $fdisplay(fd, "t_post %0d", rsp.t_post);
    $fdisplay(fd, "align %0d", $signed(u_dut.align));
    $fdisplay(fd, "peak_pre %0d", u_dut.u_seq.peak_q[0]);
    $fdisplay(fd, "peak_post %0d", u_dut.u_seq.peak_q[1]);
    $fdisplay(fd, "fine_pre %0d", $signed(u_dut.u_seq.fine_q[0]));
    $fdisplay(fd, "fine_post %0d", $signed(u_dut.u_seq.fine_q[1]));
    $fdisplay(fd, "spans %0d", spans_done);
    $fclose(fd);
    $fclose(profile_fd);
    $fclose(grid_fd);
    repeat (10) @(posedge clk);
    if (busy || u_mem.rd_outstanding[0] != 0) begin
      $display("ERROR: busy or reads outstanding after the response");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
