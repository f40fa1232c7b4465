// Block-driven testbench body shared by the OMP estimator tests.
module tb;
  import eu_pkg::*;

  localparam int unsigned Half = 5;
  localparam addr_t ScratchBase = 40'h00_1000_0000;

  // PLUSARGS AND CASE
  int unsigned     seed;
  int unsigned     cir_stall;
  int unsigned     abort_block;  // block index to abort, -1 for none
  int unsigned     abort_delay;
  int unsigned     abort_span;  // random abort delay below this, 0 keeps abort_delay
  int unsigned     abort_reads;  // abort once this many reads of the block are taken, 0 for none
  int unsigned     error_block;  // block whose pilot reads return SLVERR, -1 for none
  int unsigned     reset_block;  // block cut by a core reset, -1 for none
  int unsigned     reset_delay;
  longint unsigned watchdog;
  int n_log2, dp_log2, o_log2, k0, pilots, lg, s_max, eta, chan_mask, blocks, cir_enable;

  // DUT AND MODELS
  logic                clk;
  logic                rst_n;
  eu_job_t             job;
  logic                abort;
  logic                cmd_valid;
  logic                cmd_ready;
  eu_blk_cmd_t         cmd;
  logic                done_valid;
  eu_blk_done_t        done;
  eu_fft_req_t         fft_req;
  eu_fft_rsp_t         fft_rsp;
  eu_cir_entry_t       cir;
  logic                cir_ready;
  eu_mem_req_t   [1:0] mem_req;
  eu_mem_rsp_t   [1:0] mem_rsp;

  initial begin
    clk = 1'b0;
    forever #Half clk = !clk;
  end

  eu_omp #(
      .Cfg      (EuCfgDefault),
      .mem_req_t(eu_mem_req_t),
      .mem_rsp_t(eu_mem_rsp_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .job_i       (job),
      .abort_i     (abort),
      .cmd_valid_i (cmd_valid),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd),
      .done_valid_o(done_valid),
      .done_o      (done),
      .fft_req_o   (fft_req),
      .fft_rsp_i   (fft_rsp),
      .cir_o       (cir),
      .cir_ready_i (cir_ready),
      .rd_req_o    (mem_req[0]),
      .rd_rsp_i    (mem_rsp[0]),
      .wr_req_o    (mem_req[1]),
      .wr_rsp_i    (mem_rsp[1])
  );

  eu_tb_mem_port #(
      .NumPorts(2)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp)
  );

`ifdef OMP_EU_FFT
  eu_fft_rsp_t fft_rsp_a;
  eu_fft #(
      .Cfg      (EuCfgDefault),
      .fft_req_t(eu_fft_req_t),
      .fft_rsp_t(eu_fft_rsp_t)
  ) u_fft (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .a_req_i('0),
      .a_rsp_o(fft_rsp_a),
      .b_req_i(fft_req),
      .b_rsp_o(fft_rsp)
  );
`else
  omp_fft_model u_fft (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (fft_req),
      .rsp_o (fft_rsp)
  );
`endif

  eu_tb_watchdog #(.DefaultLimit(20_000_000)) u_watchdog (.clk_i(clk));

  // CYCLES AND RANDOM READY
  longint cycle;
  int unsigned rng;
  int errors;

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    cir_ready <= (next_random() % 100) >= cir_stall;
  end

  // PORT ACTIVITY
  // Reads accepted in the running block time the read-counted abort. Between a done and the next
  // command the unit holds no block, so it must offer no request on either port.
  int block_reads;
  bit unit_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_idle <= 1'b1;
    end else begin
      if (mem_req[0].ar_valid && mem_rsp[0].ar_ready) block_reads++;
      if (unit_idle && (mem_req[0].ar_valid || mem_req[1].aw_valid || mem_req[1].w_valid)) begin
        $error("request on a memory port with no block held (AR %0b AW %0b W %0b)",
               mem_req[0].ar_valid, mem_req[1].aw_valid, mem_req[1].w_valid);
        errors++;
      end
      if (cmd_valid && cmd_ready) unit_idle <= 1'b0;
      else if (done_valid) unit_idle <= 1'b1;
    end
  end

  // CIR SINK
  int cir_file;
  int cir_block;
  int cir_count;
  int cir_last_count;

  always @(posedge clk) begin
    if (rst_n && cir.valid && cir_ready) begin
      $fdisplay(cir_file, "C %0d %0d %0d %08h %08h %0d", cir_block, cir.ch, cir.delay, cir.gain_re,
                cir.gain_im, cir.last);
      cir_count++;
      if (cir.last) cir_last_count++;
    end
  end

  // RESIDUAL ENERGY
  // The energy of each channel after its loads and after every chosen atom,
  // with the stop threshold, for the invariant and model checks in check.py.
  // An atom that the QR unit finds dependent is not chosen and leaves no line.
  int energy_file;

  always @(posedge clk) begin
    if (rst_n && dut.threshold_valid) begin
      $fdisplay(energy_file, "E %0d %0d 0 %08h %08h", cir_block, dut.ch_q[dut.threshold_ctx],
                dut.energy_init, dut.threshold);
    end
    for (int c = 0; c < eu_omp_pkg::Contexts; c++) begin
      if (rst_n && dut.qr_done[c] && !dut.qr_dependent[c]) begin
        $fdisplay(energy_file, "E %0d %0d %0d %08h %08h", cir_block, dut.ch_q[c],
                  dut.chosen_q[c] + 1, dut.energy[c], dut.threshold_q[c]);
      end
    end
  end

  // CASE LOADING
  eu_mode_t mode;

  task automatic read_case();
    int fd;
    fd = $fopen("cfg.txt", "r");
    if (fd == 0) $fatal(1, "cfg.txt missing");
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d",
            n_log2,
            dp_log2,
            o_log2,
            k0,
            pilots,
            lg,
            s_max,
            eta,
            chan_mask,
            blocks,
            cir_enable
        ) != 11)
      $fatal(1, "cfg.txt malformed");
    $fclose(fd);
    mode               = '0;
    mode.n_log2        = 4'(n_log2);
    mode.pilot_dp_log2 = 4'(dp_log2);
    mode.omp_o_log2    = 2'(o_log2);
    mode.pilot_k0      = 13'(k0);
    mode.pilot_count   = 12'(pilots);
    mode.lg            = 13'(lg);
    mode.s_max         = 6'(s_max);
    mode.omp_eta       = 16'(eta);
    mode.cir_enable    = cir_enable[0];
    mode.hydro_mask    = ch_mask_t'(chan_mask);
    job                = '0;
    job.mode           = mode;
    job.scratch_base   = ScratchBase;
    job.chan_mask      = ch_mask_t'(chan_mask);
  endtask

  // Pilot array and info beat of every active channel, garbage around them.
  task automatic load_block(input int blk);
    int fd;
    string name;
    logic slot;
    slot = blk[0];
    name = $sformatf("blk_%0d.txt", blk);
    fd   = $fopen(name, "r");
    if (fd == 0) $fatal(1, "%s missing", name);
    for (int c = 0; c < NumCh; c++) begin
      int y_exp;
      int noise;
      addr_t base;
      data_t word;
      if (!chan_mask[c]) continue;
      if ($fscanf(fd, "%d %h", y_exp, noise) != 2) $fatal(1, "%s malformed", name);
      word = {$urandom(), $urandom(), $urandom(), $urandom()};
      word[31:0] = {16'h0, 8'(0), 8'(y_exp)};
      word[63:32] = noise;
      u_mem.write_word(ScratchBase + addr_t'(eu_off_info(slot)) + addr_t'(16 * c), word);
      base = ScratchBase + addr_t'(eu_off_pilot(mode, slot, 3'(c)));
      for (int w = 0; w < int'(eu_pilot_stride(mode)) / 16; w++) begin
        u_mem.write_word(base + addr_t'(16 * w), {$urandom(), $urandom(), $urandom(), $urandom()});
      end
      for (int p = 0; p < pilots; p++) begin
        int re, im;
        data_t beat;
        if ($fscanf(fd, "%d %d", re, im) != 2) $fatal(1, "%s malformed", name);
        beat = u_mem.read_word(base + addr_t'(4 * p));
        beat[32*(p%4)+:32] = {16'(im), 16'(re)};
        u_mem.write_word(base + addr_t'(4 * p), beat);
      end
      base = ScratchBase + addr_t'(eu_off_h(mode, slot, 3'(c)));
      for (int w = 0; w < (1 << n_log2) / 4; w++) begin
        u_mem.write_word(base + addr_t'(16 * w), {$urandom(), $urandom(), $urandom(), $urandom()});
      end
    end
    $fclose(fd);
  endtask

  task automatic dump_block(input int out_file, input int blk);
    logic slot;
    slot = blk[0];
    for (int c = 0; c < NumCh; c++) begin
      eu_info_omp_t info;
      addr_t base;
      if (!chan_mask[c]) continue;
      info = eu_info_omp_t
          '(u_mem.read_word(ScratchBase + addr_t'(eu_off_info(slot)) + addr_t'(16 * (8 + c))));
      $fdisplay(out_file, "B %0d %0d %0d %0d", blk, c, int'(info.h_exp), int'(info.paths));
      base = ScratchBase + addr_t'(eu_off_h(mode, slot, 3'(c)));
      for (int k = 0; k < (1 << n_log2); k++) begin
        data_t beat;
        int re, im;
        beat = u_mem.read_word(base + addr_t'(4 * k));
        re   = int'($signed(beat[32*(k%4)+:16]));
        im   = int'($signed(beat[32*(k%4)+16+:16]));
        $fdisplay(out_file, "%0d %0d", re, im);
      end
    end
  endtask

  // MAIN
  initial begin
    int out_file;
    int cycle_file;
    seed = 1;
    cir_stall = 30;
    abort_block = 32'hffff_ffff;
    abort_delay = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cir_stall=%d", cir_stall));
    void'($value$plusargs("abort_block=%d", abort_block));
    void'($value$plusargs("abort_delay=%d", abort_delay));
    abort_span  = 0;
    error_block = 32'hffff_ffff;
    void'($value$plusargs("abort_span=%d", abort_span));
    abort_reads = 0;
    void'($value$plusargs("abort_reads=%d", abort_reads));
    // Even seeds may take a read count of their own, so that one test times two windows.
    if (seed % 2 == 0) void'($value$plusargs("abort_reads_even=%d", abort_reads));
    void'($value$plusargs("error_block=%d", error_block));
    reset_block = 32'hffff_ffff;
    reset_delay = 0;
    void'($value$plusargs("reset_block=%d", reset_block));

    rng = 32'h1234_5678 ^ (seed * 32'h85eb_ca6b);
    if (rng == 0) rng = 1;
    if (abort_span != 0) abort_delay = next_random() % abort_span;
    if ($value$plusargs("reset_span=%d", reset_delay)) reset_delay = next_random() % reset_delay;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    cir_count = 0;
    cir_last_count = 0;
    abort = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    rst_n = 1'b0;
    read_case();
    cir_file = $fopen("cir.txt", "w");
    out_file = $fopen("out.txt", "w");
    cycle_file = $fopen("cycles.txt", "w");
    energy_file = $fopen("energy.txt", "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int b = 0; b < blocks; b++) begin
      longint start;
      bit aborted;
      bit reset_hit;
      load_block(b);
      cir_block = b;
      if (b == int'(error_block)) begin
        addr_t low;
        low = ScratchBase + addr_t'(eu_off_pilot(mode, b[0], 3'(0)));
        u_mem.add_error_range(low, low + addr_t'(16 * NumCh * eu_pilot_stride(mode)), 2'b10);
      end
      cmd.tag       <= 2'(b % 4);
      cmd.blk       <= 16'(b);
      cmd.slot      <= b[0];
      cmd.first     <= (b == 0);
      cmd.last      <= (b == blocks - 1);
      cmd.chan_mask <= ch_mask_t'(chan_mask);
      cmd_valid     <= 1'b1;
      @(posedge clk);
      while (!cmd_ready) @(posedge clk);
      start = cycle;
      block_reads = 0;
      cmd_valid <= 1'b0;
      aborted   = 1'b0;
      reset_hit = 1'b0;
      fork
        begin
          if (b == int'(reset_block)) begin
            repeat (reset_delay) @(posedge clk);
            if (!done_valid) begin
              rst_n <= 1'b0;
              reset_hit = 1'b1;
              repeat (3) @(posedge clk);
              rst_n <= 1'b1;
            end
          end
        end
        begin
          if (b == int'(abort_block)) begin
            if (abort_reads != 0) begin
              while (block_reads < int'(abort_reads)) @(posedge clk);
            end
            repeat (abort_delay) @(posedge clk);
            if (!done_valid) begin
              abort <= 1'b1;
              aborted = 1'b1;
              @(posedge clk);
              abort <= 1'b0;
            end
          end
        end
      join_none
      @(posedge clk);
      while (!done_valid && !reset_hit) @(posedge clk);
      if (reset_hit) begin
        // The next command goes out in the first cycle after the reset.
        while (!rst_n) @(posedge clk);
        disable fork;
        abort <= 1'b0;
        $fdisplay(cycle_file, "K %0d %0d 1", b, cycle - start);
        $fdisplay(out_file, "A %0d", b);
        continue;
      end
      disable fork;
      abort <= 1'b0;
      if (done.tag != 2'(b % 4) || done.blk != 16'(b) || done.slot != b[0]) begin
        $error("block %0d: done fields tag %0d blk %0d slot %0d", b, done.tag, done.blk, done.slot);
        errors++;
      end
      if (done.axi_error != (b == int'(error_block))) begin
        $error("block %0d: axi_error %0d", b, done.axi_error);
        errors++;
      end
      if (b == int'(error_block)) begin
        u_mem.clear_error_ranges();
        aborted = 1'b1;
      end
      $fdisplay(cycle_file, "K %0d %0d %0d", b, cycle - start, aborted);
      if (!aborted) dump_block(out_file, b);
      else $fdisplay(out_file, "A %0d", b);
      repeat (int'(next_random() % 20)) @(posedge clk);
    end

    repeat (20) @(posedge clk);
    if (u_mem.total_outstanding() != 0) begin
      $error("bursts still outstanding at the end");
      errors++;
    end
    $fclose(cir_file);
    $fclose(out_file);
    $fclose(cycle_file);
    $fclose(energy_file);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // The estimator must never stall the engine's result stream.
  a_out_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fft_rsp.out_valid |-> fft_req.out_ready)
  else $error("out_ready low under out_valid");

endmodule
