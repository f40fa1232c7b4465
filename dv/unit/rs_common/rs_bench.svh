// Resampler bench shared by the rs_* tests, driven by the files that gen.py writes.
module tb;
  import eu_pkg::*;

  localparam int unsigned CorePeriod = 3000;
  localparam int unsigned MaxFrames = 1 << 17;
  localparam int unsigned ProtoWords = 65 * 64;
  localparam logic [31:0] Sentinel = 32'h5a5a_a5a5;
  localparam int unsigned AbortLimit = 2000;  // cycles from abort to done

  // CASE SETTINGS
  int unsigned             n_log2;
  int unsigned             lg;
  int unsigned             taps;
  int unsigned             osr_log2;
  int unsigned             ring_log2;
  int unsigned             nblk;
  int unsigned             chan_mask;
  int unsigned             rs_bank;
  addr_t                   ring_base;
  addr_t                   scratch_base;
  logic            [ 79:0] rs_start;
  logic            [ 35:0] rs_step;
  logic            [ 31:0] cd_step;
  logic            [ 55:0] t_pre;
  longint unsigned         ring_first;
  int unsigned             ring_count;
  longint unsigned         commit_start;
  int unsigned             commit_period;
  int                      abort_blk;
  int unsigned             abort_delay;
  int unsigned             lat_min;
  int unsigned             lat_max;
  int unsigned             ready_pct;
  int unsigned             valid_pct;
  longint unsigned         cycle_budget;  // per block, 0 is no limit
  longint unsigned         first_frame                               [         $];
  longint unsigned         last_frame                                [         $];

  logic            [255:0] ring_data                                 [ MaxFrames];
  logic            [ 17:0] proto                                     [ProtoWords];

  // CLOCK AND DUT
  logic                    clk;
  logic                    rst_n;
  eu_job_t                 job;
  logic                    abort;
  eu_tbl_wr_t              tbl_wr;
  frame_idx_t              commit_ptr;
  logic                    cmd_valid;
  logic                    cmd_ready;
  eu_blk_cmd_t             cmd;
  logic                    done_valid;
  eu_blk_done_t            done;
  eu_mem_req_t     [  1:0] port_req;
  eu_mem_rsp_t     [  1:0] port_rsp;
  logic                    span_valid;
  logic                    span_ready;
  eu_rs_span_t             span;
  logic                    point_valid;
  logic                    point_ready;
  eu_rs_point_t            point;
  logic                    span_done;
  logic                    span_error;
  bit                      span_mode;

  int unsigned             errors;
  longint unsigned         cycle;
  longint unsigned         abort_cycle;
  bit                      block_done;
  bit                      axi_errors;
  bit                      abort_in_setup;
  int unsigned             reset_at;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  eu_tb_watchdog #(.DefaultLimit(3_000_000)) u_watchdog (.clk_i(clk));

  eu_resampler u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_i        (job),
      .abort_i      (abort),
      .tbl_wr_i     (tbl_wr),
      .commit_ptr_i (commit_ptr),
      .cmd_valid_i  (cmd_valid),
      .cmd_ready_o  (cmd_ready),
      .cmd_i        (cmd),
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

  eu_tb_mem_port #(
      .NumPorts(2)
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
    longint unsigned first;
    longint unsigned last;
    fd = $fopen("cfg.txt", "r");
    if (fd == 0) $fatal(1, "cfg.txt missing");
    count = $fscanf(
        fd,
        "%d %d %d %d %d %d %h %d",
        n_log2,
        lg,
        taps,
        osr_log2,
        ring_log2,
        nblk,
        chan_mask,
        rs_bank
    );
    count += $fscanf(
        fd, "%h %h %h %h %h %h", ring_base, scratch_base, rs_start, rs_step, cd_step, t_pre
    );
    count += $fscanf(
        fd,
        "%d %d %d %d %d %d",
        ring_first,
        ring_count,
        commit_start,
        commit_period,
        abort_blk,
        abort_delay
    );
    count += $fscanf(fd, "%d %d %d %d %d", lat_min, lat_max, ready_pct, valid_pct, cycle_budget);
    if (count != 25) $fatal(1, "cfg.txt has %0d of 25 fields", count);
    for (int b = 0; b < int'(nblk); b++) begin
      if ($fscanf(fd, "%d %d", first, last) != 2) $fatal(1, "cfg.txt lacks block %0d", b);
      first_frame.push_back(first);
      last_frame.push_back(last);
    end
    $fclose(fd);
    if (ring_count > MaxFrames) $fatal(1, "ring preload too long");
    $readmemh("ring.hex", ring_data, 0, ring_count - 1);
    $readmemh("proto.hex", proto);
  endtask

  // RING MODEL
  function automatic addr_t frame_addr(input longint unsigned frame);
    return ring_base + addr_t'((frame & ((64'd1 << ring_log2) - 1)) << 5);
  endfunction

  task automatic store_frame(input longint unsigned frame);
    logic [255:0] value;
    value = ring_data[frame-ring_first];
    u_mem.write_word(frame_addr(frame), value[127:0]);
    u_mem.write_word(frame_addr(frame) + 40'd16, value[255:128]);
  endtask

  longint unsigned ring_end;
  frame_idx_t      commit_init;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_ptr <= commit_init;
    end else if (commit_period != 0 && cycle % commit_period == 0 && commit_ptr < ring_end) begin
      store_frame(commit_ptr);
      commit_ptr <= commit_ptr + 1;
    end
  end

  // READ MONITOR
  // Ring reads of a block must run contiguously over its window, in aligned pieces of up to
  // eight frames, and stay below the committed pointer.
  int              cur_blk;
  longint unsigned read_cursor;
  longint unsigned reads_seen;

  always @(posedge clk) begin
    if (rst_n && port_req[0].ar_valid && port_rsp[0].ar_ready) begin
      automatic int unsigned frames = (int'(port_req[0].ar_len) + 1) / 2;
      if (port_req[0].ar_len[0] != 1'b1) begin
        $display("ERROR: ring read of %0d beats", port_req[0].ar_len + 1);
        errors++;
      end
      if (port_req[0].ar_addr != frame_addr(read_cursor)) begin
        $display("ERROR: block %0d read at %h, expected frame %0d at %h", cur_blk,
                 port_req[0].ar_addr, read_cursor, frame_addr(read_cursor));
        errors++;
      end
      if ((read_cursor % 8) + frames > 8) begin
        $display("ERROR: read of %0d frames from frame %0d crosses an aligned group", frames,
                 read_cursor);
        errors++;
      end
      if (read_cursor + frames > commit_ptr) begin
        $display("ERROR: read up to frame %0d with committed pointer %0d",
                 read_cursor + frames - 1, commit_ptr);
        errors++;
      end
      if (read_cursor + frames > last_frame[cur_blk] + 1) begin
        $display("ERROR: block %0d reads past frame %0d", cur_blk, last_frame[cur_blk]);
        errors++;
      end
      read_cursor += frames;
      reads_seen += frames;
    end
  end

  // WRITE MONITOR
  logic        [31:0] stride;
  addr_t              aw_queue[$];
  int unsigned        wbeat;

  function automatic addr_t array_base(input int unsigned slot, input int unsigned ch);
    return scratch_base + addr_t'(eu_off_rs(job.mode, 1'(slot), 3'(ch)));
  endfunction

  always @(posedge clk) begin
    if (rst_n && port_req[1].aw_valid && port_rsp[1].aw_ready) begin
      automatic bit ok = 0;
      for (int ch = 0; ch < 8; ch++) begin
        automatic addr_t base = array_base(cur_blk % 2, ch);
        if (port_req[1].aw_addr >= base
            && port_req[1].aw_addr + ((addr_t'(port_req[1].aw_len) + 1) << 4) <= base + stride
            && chan_mask[ch])
          ok = 1;
      end
      if (!ok) begin
        $display("ERROR: scratch write at %h outside the active arrays of slot %0d",
                 port_req[1].aw_addr, cur_blk % 2);
        errors++;
      end
    end
  end

  // W BEATS AGAINST AW
  // Every burst must carry exactly its AW's beats, the last with WLAST, and every sample written
  // in an aborted block goes to writes.txt for check.py.
  typedef struct {
    addr_t       addr;
    int unsigned len;
  } aw_rec_t;

  aw_rec_t     w_owed        [$];
  int unsigned w_beat;
  int          write_fd;
  bit          record_writes;

  task automatic record_beat(input addr_t addr, input data_t data, input strb_t strb);
    for (int ch = 0; ch < 8; ch++) begin
      automatic addr_t base = array_base(cur_blk % 2, ch);
      if (addr >= base && addr < base + addr_t'(stride)) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (strb[4*lane+:4] == 4'hf) begin
            $fdisplay(write_fd, "%0d %0d %h", ch, int'(addr - base) / 4 + lane, data[32*lane+:32]);
          end else if (strb[4*lane+:4] != 4'h0) begin
            $display("ERROR: beat at %h with strobes %h inside a sample", addr, strb);
            errors++;
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      w_owed.delete();
      w_beat = 0;
    end else begin
      if (port_req[1].aw_valid && port_rsp[1].aw_ready) begin
        w_owed.push_back('{port_req[1].aw_addr, int'(port_req[1].aw_len)});
      end
      if (port_req[1].w_valid && port_rsp[1].w_ready) begin
        if (w_owed.size() == 0) begin
          $display("ERROR: W beat with no burst taken");
          errors++;
        end else begin
          if (port_req[1].w_last != (w_beat == w_owed[0].len)) begin
            $display("ERROR: W beat %0d of a %0d-beat burst at %h has WLAST %0b", w_beat,
                     w_owed[0].len + 1, w_owed[0].addr, port_req[1].w_last);
            errors++;
          end
          if (record_writes) begin
            record_beat(w_owed[0].addr + addr_t'(16 * w_beat), port_req[1].w_data,
                        port_req[1].w_strb);
          end
          if (port_req[1].w_last || w_beat == w_owed[0].len) begin
            void'(w_owed.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
    end
  end

  // NO BURST AFTER A STOP
  // From the first edge that samples the abort to the block's done, no AW may rise.
  bit stop_seen;
  bit aw_valid_prev;

  always @(posedge clk) begin
    aw_valid_prev <= port_req[1].aw_valid;
    if (!rst_n || block_done) begin
      stop_seen <= 1'b0;
    end else if (abort) begin
      stop_seen <= 1'b1;
    end
    if (rst_n && stop_seen && port_req[1].aw_valid && !aw_valid_prev) begin
      $display("ERROR: write burst at %h raised %0d cycles after the abort", port_req[1].aw_addr,
               cycle - abort_cycle);
      errors++;
    end
  end

  // STOP TARGETS IN THE STORE
  // With +rs_stop_target the abort waits, after its delay, for a state of the store's burst
  // writer: 0 between channels, 1 feeding before AW with beats read, 2 the same while the
  // burst limit holds AW back, 3 AW raised and not yet taken, 4 AW taken and W partly sent.
  // With stop_last the writer must also be at the last channel of its group, or past it for 0.
  int          stop_kind;
  bit          stop_last;
  int unsigned runs;  // aborted commands so far

  function automatic int unsigned last_channel();
    for (int ch = 7; ch > 0; ch--) if (chan_mask[ch]) return ch;
    return 0;
  endfunction

  function automatic bit stop_target();
    if (stop_last && int'(u_dut.u_store.chan_q) != (stop_kind == 0 ? 8 : last_channel())) begin
      return 1'b0;
    end
    case (stop_kind)
      0: return int'(u_dut.u_store.wr_state_q) == 1;
      1:
      return int'(u_dut.u_store.wr_state_q) == 2 && !u_dut.u_store.aw_valid_q
          && !u_dut.u_store.aw_sent_q && u_dut.u_store.issued_q != '0;
      2:
      return int'(u_dut.u_store.wr_state_q) == 2 && !u_dut.u_store.aw_valid_q
          && !u_dut.u_store.aw_sent_q && u_dut.u_store.issued_q > 5'd2
          && int'(u_dut.u_store.b_owed_q) == int'(EuCfgDefault.MemOutstanding);
      3: return port_req[1].aw_valid;
      default: return w_owed.size() != 0 && w_beat != 0;
    endcase
  endfunction

  // TRAFFIC OF THE OPEN COMMAND
  // Bursts and error responses from the accept of a block or span to its done. An aborted
  // command must report exactly the errors that its own traffic met.
  int unsigned cmd_bursts;
  int unsigned cmd_error_responses;

  always @(posedge clk) begin
    if (!rst_n || (cmd_valid && cmd_ready) || (span_valid && span_ready)) begin
      cmd_bursts          <= 0;
      cmd_error_responses <= 0;
    end else begin
      cmd_bursts <= cmd_bursts + int'(port_req[0].ar_valid && port_rsp[0].ar_ready)
                  + int'(port_req[1].aw_valid && port_rsp[1].aw_ready);
      cmd_error_responses <= cmd_error_responses
          + int'(port_rsp[0].r_valid && port_req[0].r_ready && port_rsp[0].r_resp != AxiRespOkay)
          + int'(port_rsp[1].b_valid && port_req[1].b_ready && port_rsp[1].b_resp != AxiRespOkay);
    end
  end

  task automatic check_abort_traffic(input string kind, input int unsigned blk);
    $display("%s %0d aborted with %0d bursts and %0d error responses", kind, blk, cmd_bursts,
             cmd_error_responses);
    if (abort_in_setup && cmd_bursts != 0) begin
      $display("ERROR: %s %0d issued %0d bursts after an abort in its setup", kind, blk,
               cmd_bursts);
      errors++;
    end
  endtask

  // SCRATCH DUMP
  int out_fd;
  int pos_fd;

  task automatic fill_slot(input int unsigned slot);
    for (int ch = 0; ch < 8; ch++) begin
      for (int unsigned word = 0; word < stride / 16; word++) begin
        u_mem.write_word(array_base(slot, ch) + addr_t'(16 * word), {4{Sentinel}});
      end
    end
  endtask

  task automatic dump_slot(input int label, input int unsigned slot);
    for (int ch = 0; ch < 8; ch++) begin
      for (int unsigned m = 0; m < stride / 4; m++) begin
        automatic addr_t addr = array_base(slot, ch) + addr_t'(4 * m);
        automatic data_t word = u_mem.read_word(addr);
        $fdisplay(out_fd, "%0d %0d %0d %h", label, ch, m, word[32*addr[3:2]+:32]);
      end
    end
  endtask

  // STIMULUS
  task automatic load_tables();
    for (int bank = 0; bank < 2; bank++) begin
      for (int word = 0; word < int'(ProtoWords); word++) begin
        @(negedge clk);
        tbl_wr.valid    = 1'b1;
        tbl_wr.table_id = TblRsProto;
        tbl_wr.bank     = 1'(bank);
        tbl_wr.addr     = 14'(word);
        // The unused bank holds the negated table, so a wrong bank select shows.
        tbl_wr.data     = (bank == int'(rs_bank)) ? 32'(proto[word]) : 32'(-proto[word]);
      end
    end
    @(negedge clk);
    tbl_wr = '0;
  endtask

  // With +rs_axi_errors, block 1 reads eight frames that answer SLVERR and block 2 writes into
  // arrays that answer DECERR.
  task automatic error_block(input int unsigned blk, output bit expect_error);
    longint unsigned mid;
    expect_error = 1'b0;
    if (axi_errors && blk == 1) begin
      mid = (first_frame[1] + last_frame[1]) / 2;
      mid -= mid % 8;
      u_mem.add_error_range(frame_addr(mid), frame_addr(mid) + 40'd255, AxiRespSlvErr);
      expect_error = 1'b1;
    end
    if (axi_errors && blk == 2) begin
      u_mem.add_error_range(array_base(0, 0), array_base(0, 7) + addr_t'(stride) - 1,
                            AxiRespDecErr);
      expect_error = 1'b1;
    end
  endtask

  task automatic run_block(input int unsigned blk, input bit first, input int label,
                           input bit expect_abort, input bit release_reset = 1'b0);
    longint unsigned start_cycle;
    longint unsigned cycles;
    bit              expect_error;
    cur_blk     = int'(blk);
    read_cursor = first_frame[blk];
    fill_slot(blk % 2);
    error_block(blk, expect_error);
    @(negedge clk);
    // The command meets the first cycle after a reset.
    if (release_reset) rst_n = 1'b1;
    cmd_valid     = 1'b1;
    cmd.tag       = job.tag;
    cmd.blk       = 16'(blk);
    cmd.slot      = 1'(blk % 2);
    cmd.first     = first;
    cmd.last      = blk == nblk - 1;
    cmd.chan_mask = ch_mask_t'(chan_mask);
    do @(posedge clk); while (!cmd_ready);
    start_cycle = cycle;
    @(negedge clk);
    cmd_valid  = 1'b0;
    block_done = 1'b0;
    if (expect_abort) begin
      record_writes = stop_kind >= 0;
      runs++;
      fork
        begin
          automatic int unsigned run = runs;
          repeat (abort_delay) @(negedge clk);
          if (stop_kind >= 0) begin
            while (!block_done && !stop_target()) @(negedge clk);
          end
          // The block may have ended, and the next one begun, while the abort waited.
          if (!block_done && runs == run) begin
            abort       = 1'b1;
            abort_cycle = cycle;
            if (stop_kind >= 0) begin
              $display("stop of kind %0d in group %0d channel %0d, %0d beats read, %0d bursts owed",
                       stop_kind, u_dut.u_store.group_head.group, u_dut.u_store.chan_q,
                       u_dut.u_store.issued_q, u_dut.u_store.b_owed_q);
            end
          end
        end
      join_none
    end
    do @(posedge clk); while (!done_valid);
    block_done = 1'b1;
    cycles = cycle - start_cycle;
    if (expect_abort) begin
      check_abort_traffic("block", blk);
      expect_error  = cmd_error_responses != 0;
      record_writes = 1'b0;
      if (stop_kind >= 0 && !abort) begin
        $display("ERROR: block %0d ended before the store reached stop target %0d", blk, stop_kind);
        errors++;
      end
    end
    if (w_owed.size() != 0) begin
      $display("ERROR: block %0d done with %0d bursts owed W beats", blk, w_owed.size());
      errors++;
    end
    if (done.tag != job.tag || done.blk != 16'(blk) || done.slot != 1'(blk % 2)) begin
      $display("ERROR: done names tag %0d block %0d slot %0d", done.tag, done.blk, done.slot);
      errors++;
    end
    if (done.axi_error != expect_error) begin
      $display("ERROR: block %0d reports axi_error %0b, expected %0b", blk, done.axi_error,
               expect_error);
      errors++;
    end
    u_mem.clear_error_ranges();
    #1;
    if (u_mem.rd_outstanding[0] != 0 || u_mem.wr_outstanding[1] != 0) begin
      $display("ERROR: block %0d done with %0d reads and %0d writes outstanding", blk,
               u_mem.rd_outstanding[0], u_mem.wr_outstanding[1]);
      errors++;
    end
    if (!expect_abort) begin
      if (read_cursor != last_frame[blk] + 1) begin
        $display("ERROR: block %0d read frames %0d to %0d, expected up to %0d", blk,
                 first_frame[blk], read_cursor - 1, last_frame[blk]);
        errors++;
      end
      dump_slot(label, blk % 2);
      $fdisplay(pos_fd, "%0d %h", label, u_dut.pos_next_q);
      $display("block %0d: %0d cycles, %0d outputs per channel, %0d taps", blk, cycles,
               (1 << n_log2) + lg, taps);
      if (cycle_budget != 0 && cycles > cycle_budget) begin
        $display("ERROR: block %0d took %0d cycles, budget %0d", blk, cycles, cycle_budget);
        errors++;
      end
    end else if (abort) begin
      $display("block %0d aborted after %0d cycles, done %0d cycles later", blk, abort_delay,
               cycle - abort_cycle);
      if (cycle - abort_cycle > AbortLimit) begin
        $display("ERROR: abort took %0d cycles to drain", cycle - abort_cycle);
        errors++;
      end
    end else begin
      $display("block %0d finished before the abort", blk);
    end
    @(negedge clk);
    abort = 1'b0;
  endtask

  // SPAN MODE
  // With +rs_span each block window is requested as a refinement span of the same positions,
  // and its points are written to the dump as if they were the block's scratch arrays.
  int unsigned span_points;
  bit          span_last_seen;

  always @(posedge clk) begin
    point_ready <= ($urandom % 100) < 70;
    if (rst_n && point_valid && point_ready && span_mode) begin
      if (span_last_seen) begin
        $display("ERROR: point after the last one of the span");
        errors++;
      end
      if (point.last != (span_points + 1 == (1 << n_log2) + lg)) begin
        $display("ERROR: last flag %0b on point %0d", point.last, span_points);
        errors++;
      end
      for (int ch = 0; ch < 8; ch++) begin
        automatic addr_t addr = array_base(cur_blk % 2, ch) + addr_t'(4 * span_points);
        if (chan_mask[ch]) u_mem.write_word(addr & ~addr_t'(15), span_word(addr, point.sample[ch]));
      end
      span_last_seen = point.last;
      span_points++;
    end
    if (rst_n && span_mode && done_valid) begin
      $display("ERROR: block done in span mode");
      errors++;
    end
    if (rst_n && !span_mode && (span_done || point_valid)) begin
      $display("ERROR: span output in block mode");
      errors++;
    end
  end

  function automatic data_t span_word(input addr_t addr, input cplx16_t sample);
    data_t word;
    word = u_mem.read_word(addr & ~addr_t'(15));
    word[32*addr[3:2]+:32] = {sample.im, sample.re};
    return word;
  endfunction

  task automatic run_span(input int unsigned blk, input int label, input bit expect_abort);
    longint unsigned        start_cycle;
    bit                     expect_error;
    logic            [79:0] position;
    cur_blk        = int'(blk);
    read_cursor    = first_frame[blk];
    span_points    = 0;
    span_last_seen = 1'b0;
    fill_slot(blk % 2);
    error_block(blk, expect_error);
    expect_error = expect_error && blk == 1;
    position = rs_start + 80'(blk) * 80'((1 << n_log2) + lg) * 80'(rs_step);
    @(negedge clk);
    span_valid      = 1'b1;
    span.start      = position;
    span.step       = rs_step;
    span.count      = 16'((1 << n_log2) + lg);
    span.cd_step_in = cd_step;
    span.rot_origin = t_pre[55:8];
    span.chan_mask  = ch_mask_t'(chan_mask);
    do @(posedge clk); while (!span_ready);
    start_cycle = cycle;
    @(negedge clk);
    span_valid = 1'b0;
    block_done = 1'b0;
    if (expect_abort) begin
      fork
        begin
          repeat (abort_delay) @(negedge clk);
          if (!block_done) begin
            abort       = 1'b1;
            abort_cycle = cycle;
          end
        end
      join_none
    end
    do @(posedge clk); while (!span_done);
    block_done = 1'b1;
    if (expect_abort) begin
      check_abort_traffic("span", blk);
      expect_error = cmd_error_responses != 0;
    end
    if (span_error != expect_error) begin
      $display("ERROR: span %0d reports an AXI error %0b, expected %0b", blk, span_error,
               expect_error);
      errors++;
    end
    u_mem.clear_error_ranges();
    #1;
    if (u_mem.rd_outstanding[0] != 0 || point_valid) begin
      $display("ERROR: span %0d done with %0d reads outstanding or points left", blk,
               u_mem.rd_outstanding[0]);
      errors++;
    end
    if (!expect_abort) begin
      if (!span_last_seen || span_points != (1 << n_log2) + lg) begin
        $display("ERROR: span %0d gave %0d points", blk, span_points);
        errors++;
      end
      if (read_cursor != last_frame[blk] + 1) begin
        $display("ERROR: span %0d read frames %0d to %0d, expected up to %0d", blk,
                 first_frame[blk], read_cursor - 1, last_frame[blk]);
        errors++;
      end
      dump_slot(label, blk % 2);
      $display("span %0d: %0d cycles, %0d points, %0d taps", blk, cycle - start_cycle, span_points,
               taps);
    end else if (abort) begin
      $display("span %0d aborted after %0d cycles, done %0d cycles later", blk, abort_delay,
               cycle - abort_cycle);
      if (cycle - abort_cycle > AbortLimit) begin
        $display("ERROR: abort took %0d cycles to drain", cycle - abort_cycle);
        errors++;
      end
    end
    @(negedge clk);
    abort = 1'b0;
  endtask

  // Reset in the middle of block 1, then a fresh job whose command comes in the first cycle
  // after the reset.
  task automatic reset_block(input int unsigned blk);
    cur_blk     = int'(blk);
    read_cursor = first_frame[blk];
    fill_slot(blk % 2);
    @(negedge clk);
    cmd_valid     = 1'b1;
    cmd.blk       = 16'(blk);
    cmd.slot      = 1'(blk % 2);
    cmd.first     = 1'b0;
    cmd.last      = 1'b0;
    cmd.chan_mask = ch_mask_t'(chan_mask);
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
    for (int unsigned wait_cycle = 0; wait_cycle < reset_at; wait_cycle++) begin
      @(negedge clk);
      if (done_valid) begin
        $display("ERROR: block %0d finished before the reset", blk);
        errors++;
      end
    end
    $display("reset %0d cycles into block %0d with %0d reads and %0d writes outstanding", reset_at,
             blk, u_mem.rd_outstanding[0], u_mem.wr_outstanding[1]);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  initial begin
    errors         = 0;
    axi_errors     = $test$plusargs("rs_axi_errors");
    abort_in_setup = $test$plusargs("rs_abort_in_setup");
    if (!$value$plusargs("rs_reset_at=%d", reset_at)) reset_at = 0;
    cycle       = 0;
    rst_n       = 1'b0;
    abort       = 1'b0;
    tbl_wr      = '0;
    cmd_valid   = 1'b0;
    cmd         = '0;
    job         = '0;
    span_valid  = 1'b0;
    span        = '0;
    span_mode   = $test$plusargs("rs_span");
    commit_init = '0;
    reads_seen  = 0;
    read_case();
    u_mem.set_timing(lat_min, lat_max, ready_pct, valid_pct);

    stop_kind     = -1;
    record_writes = 1'b0;
    if ($test$plusargs("rs_stop_target")) begin
      automatic int fd = $fopen("stop.txt", "r");
      if (fd == 0 || $fscanf(fd, "%d %d", stop_kind, stop_last) != 2) begin
        $fatal(1, "stop.txt missing or incomplete");
      end
      $fclose(fd);
    end

    job.tag   = 2'd1;
    job.t_pre = t_pre;
    // A span takes its rotation origin from the request, so the job's t_pre is moved away.
    if (span_mode) job.t_pre = t_pre + (56'd777 << 8);
    job.rs_step        = rs_step;
    job.rs_start       = rs_start;
    job.cd_step_in     = cd_step;
    job.chan_mask      = ch_mask_t'(chan_mask);
    job.scratch_base   = scratch_base;
    job.mode.n_log2    = 4'(n_log2);
    job.mode.lg        = 13'(lg);
    job.mode.osr_log2  = 2'(osr_log2);
    job.mode.rs_taps   = 7'(taps);
    job.mode.rs_bank   = 1'(rs_bank);
    job.mode.ring_base = ring_base;
    job.mode.ring_log2 = 5'(ring_log2);
    stride             = eu_rs_stride(job.mode);

    ring_end           = ring_first + ring_count;
    if (commit_period == 0) begin
      for (longint unsigned f = ring_first; f < ring_end; f++) store_frame(f);
      commit_init = frame_idx_t'(ring_end);
    end else begin
      for (longint unsigned f = ring_first; f < commit_start; f++) store_frame(f);
      commit_init = frame_idx_t'(commit_start);
    end

    out_fd   = $fopen("out.txt", "w");
    pos_fd   = $fopen("pos.txt", "w");
    write_fd = $fopen("writes.txt", "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    load_tables();

    for (int unsigned b = 0; b < nblk; b++) begin
      if (span_mode) begin
        if (int'(b) == abort_blk) begin
          run_span(b, -1, 1'b1);
          run_span(0, 100, 1'b0);
          break;
        end
        run_span(b, int'(b), 1'b0);
        continue;
      end
      if (reset_at != 0 && b == 1) begin
        reset_block(b);
        run_block(0, 1'b1, 100, 1'b0, 1'b1);
        break;
      end
      if (int'(b) == abort_blk) begin
        run_block(b, b == 0, -1, 1'b1);
        // A fresh job after the abort must start clean at its own first block.
        run_block(0, 1'b1, 100, 1'b0);
        break;
      end
      run_block(b, b == 0, int'(b), 1'b0);
    end

    $fclose(out_fd);
    $fclose(pos_fd);
    $fclose(write_fd);
    repeat (20) @(posedge clk);
    $display("frames read %0d, read bursts %0d, write bursts %0d", reads_seen, u_mem.rd_bursts,
             u_mem.wr_bursts);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
