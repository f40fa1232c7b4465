// Combiner testbench with scratch and map models, random backpressure and aborts.
module tb;
  import eu_pkg::*;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  eu_job_t              job;
  logic                 abort;
  logic                 cmd_valid;
  logic                 cmd_ready;
  eu_blk_cmd_t          cmd;
  logic                 done_valid;
  eu_blk_done_t         done;
  eu_map_req_t          map_req;
  eu_map_rsp_t          map_rsp;
  eu_llr_beat_t         llr;
  logic                 llr_ready;
  logic                 stats_valid;
  eu_blk_stats_t        stats;
  logic                 stats_ready;
  logic                 snap_valid;
  logic          [63:0] snap_data;
  logic                 snap_ready;
  eu_mem_req_t   [ 0:0] mem_req;
  eu_mem_rsp_t   [ 0:0] mem_rsp;

  eu_combiner u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .abort_i      (abort),
      .cmd_valid_i  (cmd_valid),
      .cmd_ready_o  (cmd_ready),
      .cmd_i        (cmd),
      .done_valid_o (done_valid),
      .done_o       (done),
      .map_req_o    (map_req),
      .map_rsp_i    (map_rsp),
      .llr_o        (llr),
      .llr_ready_i  (llr_ready),
      .stats_valid_o(stats_valid),
      .stats_o      (stats),
      .stats_ready_i(stats_ready),
      .snap_valid_o (snap_valid),
      .snap_data_o  (snap_data),
      .snap_ready_i (snap_ready),
      .rd_req_o     (mem_req[0]),
      .rd_rsp_i     (mem_rsp[0])
  );

  eu_tb_mem_port #(
      .NumPorts(1)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp)
  );

  eu_tb_watchdog #(.DefaultLimit(3_000_000)) u_watchdog (.clk_i(clk));

  // SETTINGS
  int unsigned     seed = 1;
  int unsigned     llr_pct = 70;
  int unsigned     stats_pct = 50;
  int unsigned     snap_pct = 70;
  int unsigned     min_reads = 1;
  int              errors = 0;
  int              job_index = -1;
  logic            aborting = 1'b0;
  longint unsigned cycle = 0;
  string           abort_watch = "";  // state whose first cycle raises abort
  logic            abort_fired = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // SUBCARRIER MAP
  // The model answers one cycle after the request, as eu_regs does. The combiner drives its
  // request from a flop and takes the answer into a flop, so an entry reaches its queue three
  // cycles after the combiner decides to fetch it, two cycles later than before.
  localparam int MaxJobs = 16;

  logic [3:0] map_mem[MaxJobs*2*8192];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rsp <= '0;
    end else begin
      map_rsp.valid <= map_req.valid;
      map_rsp.entry <= map_req.valid ? map_entry_t'(map_mem[job_index * 2 * 8192 + int'({map_req.bank, map_req.index})]) : 'x;
    end
  end

  // OUTPUT SINKS
  int llr_fd, stats_fd, snap_fd, done_fd, cycles_fd;

  always @(posedge clk) begin
    llr_ready   <= ($urandom % 100) < llr_pct;
    stats_ready <= ($urandom % 100) < stats_pct;
    snap_ready  <= ($urandom % 100) < snap_pct;
  end

  always @(posedge clk) begin
    if (rst_n && llr.valid && llr_ready) begin
      $fwrite(llr_fd, "%0d %0d %0d", job_index, llr.count, llr.last);
      for (int i = 0; i < 16; i++) $fwrite(llr_fd, " %02x", llr.data[8*i+:8]);
      $fwrite(llr_fd, "\n");
      if (llr.count == 0 || llr.count > 16) begin
        $error("LLR word with count %0d", llr.count);
        errors++;
      end
    end
    if (rst_n && stats_valid && stats_ready) begin
      $fwrite(stats_fd, "%0d %x %x %x %x", job_index, stats.blk, stats.cfo_index, stats.cfo_offset,
              stats.map_mismatch);
      for (int c = 0; c < NumCh; c++) $fwrite(stats_fd, " %x", stats.paths[c]);
      for (int c = 0; c < NumCh; c++) $fwrite(stats_fd, " %x", stats.noise[c]);
      $fwrite(stats_fd, " %x\n", stats.post_snr);
    end
    if (rst_n && snap_valid && snap_ready) begin
      $fwrite(snap_fd, "%0d %x %x\n", job_index, snap_data[31:0], snap_data[63:32]);
    end
  end

  // READ BURSTS
  // The block info is one 16-beat burst, and Y and H come in 8-beat bursts of 32 bins each.
  int info_bursts = 0;
  int slot_bursts = 0;
  int blocks_done = 0;

  always @(posedge clk) begin
    if (rst_n && done_valid) blocks_done++;
    if (rst_n && mem_req[0].ar_valid && mem_rsp[0].ar_ready) begin
      if (mem_req[0].ar_len == 4'd15) begin
        info_bursts++;
      end else if (mem_req[0].ar_len == 4'd7) begin
        slot_bursts++;
      end else begin
        $error("read burst of %0d beats", int'(mem_req[0].ar_len) + 1);
        errors++;
      end
    end
  end

  // Outputs hold while stalled, except across the flush at the end of an abort.
  logic         llr_stall_q = 1'b0;
  eu_llr_beat_t llr_q;

  always @(posedge clk) begin
    llr_stall_q <= rst_n && llr.valid && !llr_ready;
    llr_q       <= llr;
    if (llr_stall_q && !aborting && llr != llr_q) begin
      $error("LLR word changed while stalled");
      errors++;
    end
  end


  // ABORT IN A NAMED STATE
  // Single-cycle states are caught on the falling edge, so abort is seen on the next rising edge
  // while the combiner is still in that state.
  always @(negedge clk) begin
    if (rst_n && abort_watch != "" && u_dut.state_q.name() == abort_watch) begin
      abort       = 1'b1;
      aborting    = 1'b1;
      abort_fired = 1'b1;
      abort_watch = "";
    end
  end

  // SCRATCH CONTENTS PER BLOCK
  typedef struct {
    addr_t addr;
    data_t data;
  } word_rec_t;

  word_rec_t block_words[int][$];

  task automatic load_memory();
    int fd;
    int id;
    addr_t addr;
    data_t data;
    word_rec_t rec;
    fd = $fopen("mem.txt", "r");
    if (fd == 0) $fatal(1, "no mem.txt");
    while ($fscanf(
        fd, "%d %h %h", id, addr, data
    ) == 3) begin
      rec.addr = addr;
      rec.data = data;
      block_words[id].push_back(rec);
    end
    $fclose(fd);
  endtask

  task automatic write_block(input int id);
    foreach (block_words[id][i]) u_mem.write_word(block_words[id][i].addr, block_words[id][i].data);
  endtask

  // ONE BLOCK
  task automatic run_block(input int unsigned blk, input logic slot, input ch_mask_t mask,
                           input logic first, input logic last, input int abort_delay,
                           input string abort_state, input logic error_expected);
    longint unsigned start;
    int              waited;
    // StIdle offers the command while abort is already asserted. Abort rises a cycle after the
    // last done, because in the step of the release there the release was seen to win.
    abort_fired = 1'b0;
    if (abort_state == "StIdle") begin
      @(posedge clk);
      abort    <= 1'b1;
      aborting <= 1'b1;
      repeat (2) @(posedge clk);
    end else if (abort_state != "-") begin
      abort_watch = abort_state;
    end
    cmd_valid     <= 1'b1;
    cmd.tag       <= job.tag;
    cmd.blk       <= 16'(blk);
    cmd.slot      <= slot;
    cmd.first     <= first;
    cmd.last      <= last;
    cmd.chan_mask <= mask;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    if (abort_state == "StIdle") abort_fired = abort;
    start = cycle;
    cmd_valid <= 1'b0;
    waited = 0;
    while (!done_valid) begin
      if (abort_delay >= 0 && waited == abort_delay) begin
        abort    <= 1'b1;
        aborting <= 1'b1;
      end
      waited++;
      @(posedge clk);
    end
    if (done.blk != 16'(blk) || done.slot != slot || done.tag != job.tag
        || done.axi_error != error_expected) begin
      $error("done %p for block %0d slot %0d", done, blk, slot);
      errors++;
    end
    if (u_mem.rd_outstanding[0] != 0) begin
      $error("done with %0d reads outstanding", u_mem.rd_outstanding[0]);
      errors++;
    end
    if (abort_state != "-" && !abort_fired) begin
      $error("block %0d done without reaching %s for its abort", blk, abort_state);
      errors++;
    end
    abort_watch = "";
    $fwrite(done_fd, "%0d %0d %0d %0d\n", job_index, blk, $countones(mask), cycle - start);
    abort <= 1'b0;
    // a negative delay aborts after the done, while the unit is idle
    if (abort_delay < -1) begin
      @(posedge clk);
      abort    <= 1'b1;
      aborting <= 1'b1;
      repeat (-abort_delay) @(posedge clk);
      abort <= 1'b0;
    end
  endtask

  // MAIN SEQUENCE
  initial begin
    int fd;
    string kind;
    string abort_state;
    int n_log2, lg, pilots, modulation, gain, stats_en, snap_en, map_bank, cfo_start;
    addr_t scratch;
    int cfo_step, nblk, abort_block, abort_delay, error_block;
    int blk, slot, id;
    logic [7:0] mask;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("llr_ready_pct=%d", llr_pct));
    void'($value$plusargs("stats_ready_pct=%d", stats_pct));
    void'($value$plusargs("snap_ready_pct=%d", snap_pct));
    void'($value$plusargs("min_reads_in_flight=%d", min_reads));
    void'($urandom(seed));
    $readmemh("map.txt", map_mem);
    load_memory();
    llr_fd    = $fopen("llr_out.txt", "w");
    stats_fd  = $fopen("stats_out.txt", "w");
    snap_fd   = $fopen("snap_out.txt", "w");
    done_fd   = $fopen("done_out.txt", "w");

    job       = '0;
    abort     = 1'b0;
    cmd_valid = 1'b0;
    cmd       = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    fd = $fopen("jobs.txt", "r");
    if (fd == 0) $fatal(1, "no jobs.txt");
    while ($fscanf(
        fd, "%s", kind
    ) == 1 && kind != "end") begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %h %d %d %d %d %d %s",
          n_log2,
          lg,
          pilots,
          modulation,
          gain,
          stats_en,
          snap_en,
          map_bank,
          cfo_start,
          scratch,
          cfo_step,
          nblk,
          abort_block,
          abort_delay,
          error_block,
          abort_state
      ));
      job_index++;
      job                   = '0;
      job.tag               = job_tag_t'(job_index);
      job.scratch_base      = scratch;
      job.mode.n_log2       = 4'(n_log2);
      job.mode.lg           = 13'(lg);
      job.mode.pilot_count  = 12'(pilots);
      job.mode.modulation   = modulation_e'(modulation);
      job.mode.llr_gain     = 16'(gain);
      job.mode.stats_enable = stats_en[0];
      job.mode.snap_enable  = snap_en[0];
      job.mode.map_bank     = map_bank[0];
      job.mode.cfo_start    = 16'(cfo_start);
      job.mode.cfo_step     = 16'(cfo_step);
      for (int b = 0; b < nblk; b++) begin
        void'($fscanf(fd, "%s %d %d %h %d", kind, blk, slot, mask, id));
        if (abort_block >= 0 && b > abort_block) continue;
        write_block(id);
        // every read of the failing block's scratch area answers SLVERR
        if (b == error_block) u_mem.add_error_range(scratch, scratch + 40'h0f_ffff, AxiRespSlvErr);
        run_block(blk, slot[0], mask, b == 0, b == nblk - 1, (b == abort_block) ? abort_delay : -1,
                  (b == abort_block) ? abort_state : "-", b == error_block);
        u_mem.clear_error_ranges();
      end
      if (abort_block >= 0) begin
        // nothing of the aborted job may follow its done
        repeat (40) begin
          @(posedge clk);
          if (llr.valid || snap_valid || stats_valid) begin
            $error("output after the aborted block's done");
            errors++;
          end
        end
        aborting = 1'b0;
      end else begin
        // the last word has been taken before the last done
        repeat (2) @(posedge clk);
        if (llr.valid) begin
          $error("LLR word left after the job's last done");
          errors++;
        end
        while (snap_valid || stats_valid) @(posedge clk);
      end
    end
    $fclose(fd);
    repeat (20) @(posedge clk);
    $fclose(llr_fd);
    $fclose(stats_fd);
    $fclose(snap_fd);
    $fclose(done_fd);
    $display("read bursts in flight at most %0d", u_mem.rd_outstanding_max[0]);
    $display("%0d info bursts and %0d Y and H bursts read", info_bursts, slot_bursts);
    if (info_bursts > blocks_done) begin
      $error("%0d 16-beat bursts for %0d blocks", info_bursts, blocks_done);
      errors++;
    end
    if (u_mem.rd_outstanding_max[0] > 4 || u_mem.rd_outstanding_max[0] < min_reads) begin
      $error("read bursts in flight at most %0d, expected %0d to 4", u_mem.rd_outstanding_max[0],
             min_reads);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
