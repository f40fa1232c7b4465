// Refinement spans written by the resampler to their scratch arrays.
module tb;
  import eu_pkg::*;

  localparam int unsigned CorePeriod = 3000;
  localparam int unsigned MaxFrames = 1 << 17;
  localparam int unsigned MaxSpans = 8;
  localparam int unsigned ProtoWords = 65 * 64;
  localparam logic [31:0] Sentinel = 32'h5a5a_a5a5;
  localparam int unsigned AbortLimit = 2000;  // cycles from abort to done
  localparam int unsigned GuardBytes = 256;  // checked below and above the span arrays

  typedef struct {
    logic [79:0]     start;
    logic [35:0]     step;
    int unsigned     count;
    logic [31:0]     cd_step;
    frame_idx_t      rot_origin;
    ch_mask_t        mask;
    addr_t           base;
    logic [31:0]     stride;
    longint unsigned first;
    longint unsigned last;
    int              abort_delay;  // -1 for none
    longint          error_frame;  // first of eight frames that answer SLVERR, -1 for none
    int              write_error;  // channel whose array answers DECERR, -1 for none
  } span_case_t;

  // CASE SETTINGS
  int unsigned             taps;
  int unsigned             osr_log2;
  int unsigned             ring_log2;
  int unsigned             rs_bank;
  int unsigned             num_spans;
  addr_t                   ring_base;
  longint unsigned         ring_first;
  int unsigned             ring_count;
  int unsigned             lat_min;
  int unsigned             lat_max;
  int unsigned             ready_pct;
  int unsigned             valid_pct;
  span_case_t              spans         [  MaxSpans];

  logic            [255:0] ring_data     [ MaxFrames];
  logic            [ 17:0] proto         [ProtoWords];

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

  int unsigned             errors;
  longint unsigned         cycle;
  longint unsigned         abort_cycle;
  bit                      span_finished;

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
    longint unsigned cycles;
    fd = $fopen("cfg.txt", "r");
    if (fd == 0) $fatal(1, "cfg.txt missing");
    count = $fscanf(fd, "%d %d %d %d %d", taps, osr_log2, ring_log2, rs_bank, num_spans);
    count += $fscanf(fd, "%h %d %d", ring_base, ring_first, ring_count);
    count += $fscanf(fd, "%d %d %d %d", lat_min, lat_max, ready_pct, valid_pct);
    if (count != 12) $fatal(1, "cfg.txt has %0d of 12 fields", count);
    if (num_spans == 0 || num_spans > MaxSpans) $fatal(1, "cfg.txt names %0d spans", num_spans);
    cycles = 100_000;
    for (int s = 0; s < int'(num_spans); s++) begin
      count = $fscanf(
          fd,
          "%h %h %d %h %h %h %h %h %d %d %d %d %d",
          spans[s].start,
          spans[s].step,
          spans[s].count,
          spans[s].cd_step,
          spans[s].rot_origin,
          spans[s].mask,
          spans[s].base,
          spans[s].stride,
          spans[s].first,
          spans[s].last,
          spans[s].abort_delay,
          spans[s].error_frame,
          spans[s].write_error
      );
      if (count != 13) $fatal(1, "cfg.txt span %0d has %0d of 13 fields", s, count);
      cycles += 3 * longint'(spans[s].count) * (2 * taps + 1) + 20_000;
    end
    $fclose(fd);
    u_watchdog.set_limit(cycles);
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

  // READ MONITOR
  // Ring reads of a span run in order over its frames in aligned pieces of up to eight frames.
  int              cur_span;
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
        $display("ERROR: span %0d read at %h, expected frame %0d at %h", cur_span,
                 port_req[0].ar_addr, read_cursor, frame_addr(read_cursor));
        errors++;
      end
      if ((read_cursor % 8) + frames > 8) begin
        $display("ERROR: read of %0d frames from frame %0d crosses an aligned group", frames,
                 read_cursor);
        errors++;
      end
      if (read_cursor + frames > spans[cur_span].last + 1) begin
        $display("ERROR: span %0d reads past frame %0d", cur_span, spans[cur_span].last);
        errors++;
      end
      read_cursor += frames;
      reads_seen += frames;
    end
  end

  // WRITE MONITOR
  // Every burst must lie inside the array of one channel of the span's mask, counted in whole
  // 256-byte groups of its samples.
  always @(posedge clk) begin
    if (rst_n && port_req[1].aw_valid && port_rsp[1].aw_ready) begin
      automatic bit ok = 0;
      automatic addr_t low = port_req[1].aw_addr;
      automatic addr_t high = low + ((addr_t'(port_req[1].aw_len) + 1) << 4);
      for (int ch = 0; ch < 8; ch++) begin
        automatic
        addr_t
        array = spans[cur_span].base + addr_t'(ch) * addr_t'(spans[cur_span].stride);
        automatic addr_t used = addr_t'((spans[cur_span].count * 4 + 255) / 256 * 256);
        if (spans[cur_span].mask[ch] && low >= array && high <= array + used) ok = 1;
      end
      if (!ok) begin
        $display("ERROR: span %0d writes %0d beats at %h, outside its arrays", cur_span,
                 port_req[1].aw_len + 1, low);
        errors++;
      end
    end
    if (rst_n && (point_valid || done_valid)) begin
      $display("ERROR: point or block done during a span written to scratch");
      errors++;
    end
  end

  // SCRATCH REGION
  int out_fd;

  function automatic addr_t region_low(input int s);
    return spans[s].base - addr_t'(GuardBytes);
  endfunction

  function automatic addr_t region_high(input int s);
    return spans[s].base + addr_t'(8) * addr_t'(spans[s].stride) + addr_t'(GuardBytes);
  endfunction

  task automatic fill_region(input int s);
    for (addr_t addr = region_low(s); addr < region_high(s); addr += 16) begin
      u_mem.write_word(addr, {4{Sentinel}});
    end
  endtask

  task automatic dump_region(input int s);
    for (addr_t addr = region_low(s); addr < region_high(s); addr += 4) begin
      automatic data_t word = u_mem.read_word(addr);
      $fdisplay(out_fd, "%0d %0d %h", s, addr - region_low(s), word[32*addr[3:2]+:32]);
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

  task automatic arm_errors(input int s, output bit expect_error);
    addr_t array;
    expect_error = 1'b0;
    if (spans[s].error_frame >= 0) begin
      u_mem.add_error_range(frame_addr(longint'(spans[s].error_frame)), frame_addr(
                            longint'(spans[s].error_frame)) + 40'd255, AxiRespSlvErr);
      expect_error = 1'b1;
    end
    if (spans[s].write_error >= 0) begin
      array = spans[s].base + addr_t'(spans[s].write_error) * addr_t'(spans[s].stride);
      u_mem.add_error_range(array, array + addr_t'(spans[s].stride) - 1, AxiRespDecErr);
      expect_error = 1'b1;
    end
  endtask

  task automatic run_span(input int s);
    longint unsigned        start_cycle;
    bit                     expect_error;
    logic            [79:0] position;
    cur_span    = s;
    read_cursor = spans[s].first;
    fill_region(s);
    arm_errors(s, expect_error);
    position = u_dut.pos_next_q;
    @(negedge clk);
    span_valid      = 1'b1;
    span            = '0;
    span.start      = spans[s].start;
    span.step       = spans[s].step;
    span.count      = 16'(spans[s].count);
    span.cd_step_in = spans[s].cd_step;
    span.rot_origin = spans[s].rot_origin;
    span.chan_mask  = spans[s].mask;
    span.to_scratch = 1'b1;
    span.base       = spans[s].base;
    span.stride     = spans[s].stride;
    do @(posedge clk); while (!span_ready);
    start_cycle = cycle;
    @(negedge clk);
    span_valid    = 1'b0;
    span          = '0;
    span_finished = 1'b0;
    abort_cycle   = 0;
    if (spans[s].abort_delay >= 0) begin
      fork
        begin
          repeat (spans[s].abort_delay) @(negedge clk);
          if (!span_finished) begin
            abort       = 1'b1;
            abort_cycle = cycle;
          end
        end
      join_none
    end
    do @(posedge clk); while (!span_done);
    span_finished = 1'b1;
    if (span_error != expect_error) begin
      $display("ERROR: span %0d reports an AXI error %0b, expected %0b", s, span_error,
               expect_error);
      errors++;
    end
    u_mem.clear_error_ranges();
    #1;
    if (u_mem.rd_outstanding[0] != 0 || u_mem.wr_outstanding[1] != 0) begin
      $display("ERROR: span %0d done with %0d reads and %0d writes outstanding", s,
               u_mem.rd_outstanding[0], u_mem.wr_outstanding[1]);
      errors++;
    end
    if (u_dut.pos_next_q != position) begin
      $display("ERROR: span %0d moved the block position from %h to %h", s, position,
               u_dut.pos_next_q);
      errors++;
    end
    if (spans[s].abort_delay < 0) begin
      if (read_cursor != spans[s].last + 1) begin
        $display("ERROR: span %0d read frames %0d to %0d, expected up to %0d", s, spans[s].first,
                 read_cursor - 1, spans[s].last);
        errors++;
      end
      $display("span %0d: %0d cycles, %0d outputs per channel, mask %h, %0d taps", s,
               cycle - start_cycle, spans[s].count, spans[s].mask, taps);
    end else if (abort) begin
      $display("span %0d aborted after %0d cycles, done %0d cycles later", s, spans[s].abort_delay,
               cycle - abort_cycle);
      if (cycle - abort_cycle > AbortLimit) begin
        $display("ERROR: abort took %0d cycles to drain", cycle - abort_cycle);
        errors++;
      end
    end else begin
      $display("ERROR: span %0d finished before its abort", s);
      errors++;
    end
    dump_region(s);
    @(negedge clk);
    abort = 1'b0;
  endtask

  initial begin
    errors      = 0;
    cycle       = 0;
    rst_n       = 1'b0;
    abort       = 1'b0;
    tbl_wr      = '0;
    cmd_valid   = 1'b0;
    cmd         = '0;
    job         = '0;
    span_valid  = 1'b0;
    span        = '0;
    point_ready = 1'b1;
    reads_seen  = 0;
    cur_span    = 0;
    read_case();
    u_mem.set_timing(lat_min, lat_max, ready_pct, valid_pct);

    // The job's own position fields are kept away from every span's values.
    job.tag            = 2'd1;
    job.t_pre          = 56'd12345 << 8;
    job.rs_step        = 36'h2_0000_0000;
    job.rs_start       = 80'd3 << 32;
    job.cd_step_in     = 32'h1111_1111;
    job.chan_mask      = '1;
    job.scratch_base   = 40'h30_0000_0000;
    job.mode.n_log2    = 4'd7;
    job.mode.lg        = 13'd16;
    job.mode.osr_log2  = 2'(osr_log2);
    job.mode.rs_taps   = 7'(taps);
    job.mode.rs_bank   = 1'(rs_bank);
    job.mode.ring_base = ring_base;
    job.mode.ring_log2 = 5'(ring_log2);
    for (longint unsigned f = ring_first; f < ring_first + ring_count; f++) store_frame(f);
    commit_ptr = frame_idx_t'(ring_first + ring_count);

    out_fd     = $fopen("out.txt", "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    load_tables();

    for (int s = 0; s < int'(num_spans); s++) run_span(s);

    $fclose(out_fd);
    repeat (20) @(posedge clk);
    $display("frames read %0d, read bursts %0d, write bursts %0d", reads_seen, u_mem.rd_bursts,
             u_mem.wr_bursts);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
