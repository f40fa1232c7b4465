// Block-level testbench of the CFO stage with the FFT engine and a memory model.
module tb;
  import eu_pkg::*;

  localparam int unsigned Half = 5;
  localparam int unsigned MaxBlocks = 8;
  localparam int unsigned MaxWindow = 2 * 8192;
  localparam int unsigned MaxPilots = 4096;
  localparam logic [31:0] PilotFill = 32'ha5a5_5a5a;  // never a stored pilot at these levels

  // CASE
  int unsigned n_log2;
  int unsigned lg;
  int unsigned cp_mode;
  int pilot_k0;
  int unsigned dp_log2;
  int unsigned pilots;
  int cfo_start;
  int unsigned cfo_step;
  int unsigned cfo_count;
  int unsigned cfo_refine;
  int unsigned chan_mask;
  longint unsigned scratch_base;
  int unsigned num_blocks;
  int unsigned block_slot[MaxBlocks];
  int unsigned block_abort[MaxBlocks];  // cycles after the command, 0 for none
  logic [3:0] map_table[8192];
  logic [31:0] window[NumCh][MaxWindow];

  int unsigned seed;
  bit error_test;  // slot 0 answers with SLVERR on its info words and first window burst
  int errors;
  longint cycle;

  // DUT AND MODELS
  logic clk;
  logic rst_n;
  eu_job_t job;
  logic abort;
  logic cmd_valid;
  logic cmd_ready;
  eu_blk_cmd_t cmd;
  logic done_valid;
  eu_blk_done_t done;
  eu_map_req_t map_req;
  eu_map_rsp_t map_rsp;
  eu_fft_req_t fft_req_a;
  eu_fft_rsp_t fft_rsp_a;
  eu_fft_req_t fft_req_b;
  eu_fft_rsp_t fft_rsp_b;
  eu_mem_req_t [1:0] mem_req;
  eu_mem_rsp_t [1:0] mem_rsp;
  eu_mem_rsp_t [1:0] port_rsp;  // mem_rsp after the response delays

  eu_cfo #(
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
      .map_req_o   (map_req),
      .map_rsp_i   (map_rsp),
      .fft_req_o   (fft_req_a),
      .fft_rsp_i   (fft_rsp_a),
      .rd_req_o    (mem_req[0]),
      .rd_rsp_i    (port_rsp[0]),
      .wr_req_o    (mem_req[1]),
      .wr_rsp_i    (port_rsp[1])
  );

  eu_fft #(
      .Cfg      (EuCfgDefault),
      .fft_req_t(eu_fft_req_t),
      .fft_rsp_t(eu_fft_rsp_t)
  ) u_fft (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .a_req_i(fft_req_a),
      .a_rsp_o(fft_rsp_a),
      .b_req_i(fft_req_b),
      .b_rsp_o(fft_rsp_b)
  );

  eu_tb_mem_port #(
      .NumPorts(2)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp)
  );

  assign fft_req_b = '0;

  // RESPONSE DELAYS
  // +b_delay_min/max hold each B response until that many cycles after the burst's last W beat,
  // and +r_delay_min/max hold the R beats of a burst until that many cycles after its AR. The
  // model's own responses are taken at once and queued here, so its port rule still holds.
  typedef struct packed {
    data_t      data;
    logic [1:0] resp;
    logic       last;
  } r_beat_t;

  int unsigned       b_delay_min;
  int unsigned       b_delay_max;
  int unsigned       r_delay_min;
  int unsigned       r_delay_max;
  bit                slow_b;
  bit                slow_r;
  longint            b_due       [$];
  logic        [1:0] b_held      [$];
  longint            r_due       [$];
  r_beat_t           r_held      [$];
  logic              b_out_valid;
  logic        [1:0] b_out_resp;
  logic              r_out_valid;
  r_beat_t           r_out_beat;

  initial begin
    slow_b = $value$plusargs("b_delay_max=%d", b_delay_max);
    slow_r = $value$plusargs("r_delay_max=%d", r_delay_max);
    if (!$value$plusargs("b_delay_min=%d", b_delay_min)) b_delay_min = 0;
    if (!$value$plusargs("r_delay_min=%d", r_delay_min)) r_delay_min = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_due.delete();
      b_held.delete();
      r_due.delete();
      r_held.delete();
    end else begin
      if (slow_b) begin
        if (port_rsp[1].b_valid && mem_req[1].b_ready) begin
          void'(b_due.pop_front());
          void'(b_held.pop_front());
        end
        if (mem_req[1].w_valid && mem_rsp[1].w_ready && mem_req[1].w_last) begin
          b_due.push_back(cycle + longint'($urandom_range(b_delay_max, b_delay_min)));
        end
        if (mem_rsp[1].b_valid && mem_req[1].b_ready) b_held.push_back(mem_rsp[1].b_resp);
      end

      if (slow_r) begin
        if (port_rsp[0].r_valid && mem_req[0].r_ready) begin
          if (r_held[0].last) void'(r_due.pop_front());
          void'(r_held.pop_front());
        end
        if (mem_req[0].ar_valid && mem_rsp[0].ar_ready) begin
          r_due.push_back(cycle + longint'($urandom_range(r_delay_max, r_delay_min)));
        end
        if (mem_rsp[0].r_valid && mem_req[0].r_ready) begin
          r_held.push_back('{data: mem_rsp[0].r_data, resp: mem_rsp[0].r_resp,
                           last: mem_rsp[0].r_last});
        end
      end
    end
  end

  // Driven on the falling edge like the model's own outputs.
  always @(negedge clk) begin
    b_out_valid <= rst_n && b_held.size() != 0 && b_due.size() != 0 && b_due[0] <= cycle;
    b_out_resp  <= (b_held.size() != 0) ? b_held[0] : 2'b00;
    r_out_valid <= rst_n && r_held.size() != 0 && r_due.size() != 0 && r_due[0] <= cycle;
    r_out_beat  <= (r_held.size() != 0) ? r_held[0] : '0;
  end

  always_comb begin
    port_rsp = mem_rsp;
    if (slow_b) begin
      port_rsp[1].b_valid = b_out_valid;
      port_rsp[1].b_resp  = b_out_resp;
    end
    if (slow_r) begin
      port_rsp[0].r_valid = r_out_valid;
      port_rsp[0].r_data  = r_out_beat.data;
      port_rsp[0].r_resp  = r_out_beat.resp;
      port_rsp[0].r_last  = r_out_beat.last;
    end
  end

  // Bursts still owed to the unit, those held here included.
  function automatic int unsigned outstanding();
    int unsigned count;
    count = u_mem.total_outstanding();
    if (slow_b) count += b_held.size();
    if (slow_r) begin
      foreach (r_held[i]) count += int'(r_held[i].last);
    end
    return count;
  endfunction

  // Map read port, answered one cycle after the request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rsp <= '0;
    end else begin
      map_rsp.valid <= map_req.valid;
      map_rsp.entry <= map_table[map_req.index];
      if (map_req.valid && map_req.bank != job.mode.map_bank) begin
        $error("map read from bank %0d", map_req.bank);
        errors++;
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #Half clk = !clk;
  end

  always_ff @(posedge clk) cycle <= cycle + 1;

  eu_tb_watchdog #(.DefaultLimit(3_000_000)) u_watchdog (.clk_i(clk));

  // CASE FILE
  task automatic read_case();
    int fd;
    int count;
    int unsigned value;
    fd = $fopen("case.txt", "r");
    if (fd == 0) $fatal(1, "case.txt missing");
    count = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %h %h %d",
        n_log2,
        lg,
        cp_mode,
        pilot_k0,
        dp_log2,
        pilots,
        cfo_start,
        cfo_step,
        cfo_count,
        cfo_refine,
        chan_mask,
        scratch_base,
        num_blocks
    );
    if (count != 13) $fatal(1, "case.txt header unreadable");
    for (int b = 0; b < num_blocks; b++) begin
      count = $fscanf(fd, "%d %d", block_slot[b], block_abort[b]);
    end
    for (int k = 0; k < (1 << n_log2); k++) begin
      count = $fscanf(fd, "%h", value);
      map_table[k] = value[3:0];
    end
    for (int ch = 0; ch < NumCh; ch++) begin
      for (int m = 0; m < (1 << n_log2) + lg; m++) begin
        count = $fscanf(fd, "%h", value);
        window[ch][m] = value;
      end
    end
    if (count != 1) $fatal(1, "case.txt ends early");
    $fclose(fd);
  endtask

  task automatic set_job();
    job                    = '0;
    job.scratch_base       = addr_t'(scratch_base);
    job.mode.n_log2        = 4'(n_log2);
    job.mode.lg            = 13'(lg);
    job.mode.cp_mode       = cp_mode[0];
    job.mode.map_bank      = 1'b1;
    job.mode.pilot_k0      = 13'(pilot_k0);
    job.mode.pilot_dp_log2 = 4'(dp_log2);
    job.mode.pilot_count   = 12'(pilots);
    job.mode.cfo_start     = 16'(cfo_start);
    job.mode.cfo_step      = 16'(cfo_step);
    job.mode.cfo_count     = 6'(cfo_count);
    job.mode.cfo_refine    = 4'(cfo_refine);
    job.chan_mask          = ch_mask_t'(chan_mask);
  endtask

  // Windows go into both slots through the memory backdoor.
  task automatic load_windows();
    addr_t base;
    data_t word;
    for (int slot = 0; slot < 2; slot++) begin
      for (int ch = 0; ch < NumCh; ch++) begin
        base = job.scratch_base + addr_t'(eu_off_rs(job.mode, slot[0], 3'(ch)));
        for (int m = 0; m < (1 << n_log2) + lg; m += 4) begin
          for (int lane = 0; lane < 4; lane++) begin
            word[32*lane+:32] = (m + lane < (1 << n_log2) + lg) ? window[ch][m+lane] : 32'd0;
          end
          u_mem.write_word(base + addr_t'(4 * m), word);
        end
      end
    end
  endtask

  // RESULT DUMP
  function automatic logic [31:0] read_sample(addr_t base, int index);
    data_t word;
    word = u_mem.read_word(base + addr_t'(4 * index));
    return word[32*(index%4)+:32];
  endfunction

  task automatic dump_block(int fd, int b, longint cycles, longint start);
    addr_t base;
    data_t word;
    logic  slot;
    slot = block_slot[b][0];
    $fdisplay(fd, "block %0d cycles %0d offset %0d grid %0d refine %0d transforms %0d", b, cycles,
              $signed(dut.u_search.best_offset_q), grid_end - start,
              (refine_end > grid_end) ? refine_end - grid_end : 0, transforms);
    for (int ch = 0; ch < NumCh; ch++) begin
      if (!chan_mask[ch]) continue;
      word = u_mem.read_word(job.scratch_base + addr_t'(eu_off_info(slot)) + addr_t'(16 * ch));
      $fdisplay(fd, "info %0d %032h", ch, word);
      base = job.scratch_base + addr_t'(eu_off_y(job.mode, slot, 3'(ch)));
      $fwrite(fd, "y %0d", ch);
      for (int k = 0; k < (1 << n_log2); k++) $fwrite(fd, " %08h", read_sample(base, k));
      $fwrite(fd, "\n");
      base = job.scratch_base + addr_t'(eu_off_pilot(job.mode, slot, 3'(ch)));
      $fwrite(fd, "p %0d", ch);
      for (int p = 0; p < pilots; p++) $fwrite(fd, " %08h", read_sample(base, p));
      $fwrite(fd, "\n");
    end
  endtask

  // Y is cleared and the pilot arrays are filled before every block, so an
  // entry that is never written shows up in the results.
  task automatic clear_outputs(logic slot);
    data_t fill;
    fill = {4{PilotFill}};
    for (int ch = 0; ch < NumCh; ch++) begin
      for (int k = 0; k < (1 << n_log2); k += 4) begin
        u_mem.write_word(job.scratch_base + addr_t'(eu_off_y(job.mode, slot, 3'(ch)
                         )) + addr_t'(4 * k), '0);
      end
      for (int p = 0; p < pilots; p += 4) begin
        u_mem.write_word(job.scratch_base + addr_t'(eu_off_pilot(job.mode, slot, 3'(ch)
                         )) + addr_t'(4 * p), fill);
      end
    end
  endtask

  // PILOT WRITE MONITOR
  // Every pilot entry of a block must be written exactly once, with whole-lane
  // strobes, and no lane past the last entry may be strobed.
  typedef struct packed {
    addr_t      addr;
    logic [3:0] len;
  } aw_entry_t;

  aw_entry_t   aw_queue            [    $];
  int unsigned w_beat;
  logic        monitor_slot;
  int unsigned pilot_writes        [NumCh] [MaxPilots];
  int          pilot_strobe_errors;

  task automatic clear_pilot_writes(logic slot);
    monitor_slot        = slot;
    pilot_strobe_errors = 0;
    for (int ch = 0; ch < NumCh; ch++) begin
      for (int p = 0; p < MaxPilots; p++) pilot_writes[ch][p] = 0;
    end
  endtask

  always @(posedge clk) begin
    addr_t     beat_addr;
    addr_t     lane_addr;
    addr_t     base;
    aw_entry_t head;
    if (rst_n && mem_req[1].aw_valid && mem_rsp[1].aw_ready) begin
      aw_queue.push_back('{addr: mem_req[1].aw_addr, len: mem_req[1].aw_len});
    end
    if (rst_n && mem_req[1].w_valid && mem_rsp[1].w_ready && aw_queue.size() != 0) begin
      head      = aw_queue[0];
      beat_addr = head.addr + addr_t'(16 * w_beat);
      for (int lane = 0; lane < 4; lane++) begin
        lane_addr = beat_addr + addr_t'(4 * lane);
        for (int ch = 0; ch < NumCh; ch++) begin
          base = job.scratch_base + addr_t'(eu_off_pilot(job.mode, monitor_slot, 3'(ch)));
          if (lane_addr >= base && lane_addr < base + addr_t'(16 * ((pilots + 3) / 4))) begin
            if (mem_req[1].w_strb[4*lane+:4] == 4'hf) begin
              pilot_writes[ch][(lane_addr-base)/4]++;
            end else if (mem_req[1].w_strb[4*lane+:4] != 4'h0) begin
              pilot_strobe_errors++;
            end
          end
        end
      end
      if (32'(w_beat) == 32'(head.len)) begin
        void'(aw_queue.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
  end

  function automatic int check_pilot_writes(int b);
    int bad;
    bad = pilot_strobe_errors;
    for (int ch = 0; ch < NumCh; ch++) begin
      if (!chan_mask[ch]) continue;
      for (int p = 0; p < 4 * ((pilots + 3) / 4); p++) begin
        if (pilot_writes[ch][p] != ((p < pilots) ? 1 : 0)) begin
          if (bad < 8) begin
            $error("block %0d ch %0d: pilot entry %0d written %0d times", b, ch, p,
                   pilot_writes[ch][p]);
          end
          bad++;
        end
      end
    end
    return bad;
  endfunction

  // HANDSHAKE MONITOR
  int           accept_count;
  int           done_count;
  longint       done_cycle;
  longint       grid_end;
  longint       refine_end;
  int           transforms;
  eu_blk_done_t last_done;

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) accept_count++;
    if (rst_n && dut.fft_granted) transforms++;
    // phase boundaries, for the cycle report only
    if (rst_n && dut.u_search.point_end) begin
      if (dut.point_eval.cand != 6'h3f) grid_end = cycle;
      else refine_end = cycle;
    end
    if (rst_n && done_valid) begin
      done_count++;
      done_cycle = cycle;
      last_done  = done;
    end
  end

  // PORT TIMING
  // Done must follow the unit's finish or drain condition by exactly one cycle, and a map
  // request must follow its result-bin handshake by exactly one cycle with that bin's index.
  logic        done_due;
  logic        map_due;
  int unsigned bin_count;
  int unsigned map_bin;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_due  <= 1'b0;
      map_due   <= 1'b0;
      bin_count <= 0;
      map_bin   <= 0;
    end else begin
      if (done_valid != done_due) begin
        $error("done_valid %0d where one cycle after the finish gives %0d", done_valid, done_due);
        errors++;
      end
      if (map_req.valid != map_due || (map_due && 32'(map_req.index) != map_bin)) begin
        $error("map request %0d for bin %0d where one cycle after the result gives %0d for %0d",
               map_req.valid, map_req.index, map_due, map_bin);
        errors++;
      end
      done_due <= dut.finish_ok || dut.drain_ok;
      map_due  <= fft_rsp_a.out_valid && fft_req_a.out_ready && !dut.drain;
      map_bin  <= bin_count;
      if (fft_rsp_a.out_valid && fft_req_a.out_ready) begin
        bin_count <= fft_rsp_a.out_last ? 0 : bin_count + 1;
      end
    end
  end

  // STIMULUS
  initial begin
    int     fd;
    longint start;
    longint cycles;
    int     waited;
    int     accepted;
    int     finished;

    errors       = 0;
    cycle        = 0;
    accept_count = 0;
    done_count   = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_case();
    set_job();
    abort     = 1'b0;
    cmd_valid = 1'b0;
    cmd       = '0;
    rst_n     = 1'b0;
    load_windows();
    w_beat = 0;
    error_test = $test$plusargs("axi_error_test");
    if (error_test) begin
      u_mem.add_error_range(job.scratch_base + addr_t'(eu_off_info(1'b0)),
                            job.scratch_base + addr_t'(eu_off_info(1'b0)) + 255, 2'b10);
      u_mem.add_error_range(job.scratch_base + addr_t'(eu_off_rs(job.mode, 1'b0, 3'd0)),
                            job.scratch_base + addr_t'(eu_off_rs(job.mode, 1'b0, 3'd0)) + 255,
                            2'b10);
    end
    for (int k = 0; k < 8192; k++) begin
      if (k >= (1 << n_log2)) map_table[k] = 4'hf;
    end
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    fd = $fopen("result.txt", "w");

    for (int b = 0; b < num_blocks; b++) begin
      repeat ($urandom_range(1, 20)) @(posedge clk);
      #1;
      clear_outputs(block_slot[b][0]);
      clear_pilot_writes(block_slot[b][0]);
      cmd.tag       = job_tag_t'(b + 1);
      cmd.blk       = 16'(b);
      cmd.slot      = block_slot[b][0];
      cmd.first     = (b == 0);
      cmd.last      = (b == num_blocks - 1);
      cmd.chan_mask = ch_mask_t'(chan_mask);
      cmd_valid     = 1'b1;
      accepted      = accept_count;
      while (accept_count == accepted) @(posedge clk);
      start      = cycle;
      grid_end   = cycle;
      refine_end = 0;
      transforms = 0;
      #1 cmd_valid = 1'b0;

      finished = done_count;
      waited   = 0;
      while (done_count == finished) begin
        if (block_abort[b] != 0 && waited == block_abort[b]) abort = 1'b1;
        @(posedge clk);
        #1;
        waited++;
      end
      cycles = done_cycle - start;

      if (last_done.tag != job_tag_t'(b + 1) || last_done.blk != 16'(b)
          || last_done.slot != block_slot[b][0]) begin
        $error("block %0d: done carries tag %0d blk %0d slot %0d", b, last_done.tag, last_done.blk,
               last_done.slot);
        errors++;
      end
      if (last_done.axi_error != (error_test && block_slot[b] == 0)) begin
        $error("block %0d: axi_error %0d", b, last_done.axi_error);
        errors++;
      end
      if (last_done.axi_error) begin
        if (outstanding() != 0) begin
          $error("block %0d: done with %0d bursts outstanding", b, outstanding());
          errors++;
        end
        $display("block %0d done with an AXI error after %0d cycles", b, cycles);
        $fdisplay(fd, "axierror %0d cycles %0d", b, cycles);
      end else if (abort) begin
        if (outstanding() != 0) begin
          $error("block %0d: done with %0d bursts outstanding after abort", b, outstanding());
          errors++;
        end
        $display("block %0d aborted after %0d cycles, done after %0d", b, block_abort[b], cycles);
        $fdisplay(fd, "aborted %0d cycles %0d", b, cycles);
      end else begin
        $display("block %0d done in %0d cycles, offset %0d", b, cycles,
                 $signed(dut.u_search.best_offset_q));
        errors += check_pilot_writes(b);
        dump_block(fd, b, cycles, start);
      end
      abort = 1'b0;
    end

    repeat (50) @(posedge clk);
    if (done_count != num_blocks) begin
      $error("%0d done reports for %0d blocks", done_count, num_blocks);
      errors++;
    end
    $fclose(fd);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
