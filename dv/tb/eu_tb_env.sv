// Top-level test environment: the receiver with its clocks, resets and every testbench model.
module eu_tb_env #(
    parameter eu_pkg::eu_cfg_t Cfg = eu_pkg::EuCfgDefault,
    parameter longint unsigned WatchdogCycles = 2_000_000
) ();
  import eu_pkg::*;
  /* verilator lint_off UNUSEDPARAM */
  `include "eu_reg_map.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam realtime CorePeriod = 3.0ns;  // 333 MHz

  // CLOCKS AND RESETS
  logic                                  clk;
  /* verilator lint_off SYNCASYNCNET */
  // The memory model resets asynchronously and samples the reset on the clock as well.
  logic                                  rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                                  tdm_rst_n;
  logic                                  tdm_bclk;
  logic                                  tdm_fsync;
  logic            [Cfg.NumTdmLines-1:0] tdm_data;

  eu_apb_req_t                           apb_req;
  eu_apb_rsp_t                           apb_rsp;
  eu_axi_req_t                           axi_req;
  eu_axi_rsp_t                           axi_rsp;
  logic                                  irq;

  longint unsigned                       cycle;
  longint unsigned                       release_cycle;  // cycle of the last rise of rst_n
  int unsigned                           bclk_ratio;  // bit clock period in core clock periods
  logic            [               31:0] irq_causes;  // every cause seen by wait_jobs

  // Both resets fall shortly after time zero, before the first clock edge. Starting them at
  // zero would give no negative edge, and the random flop state would reach the ports until
  // the first rising edge.
  initial begin
    clk           = 1'b0;
    rst_n         = 1'b1;
    tdm_rst_n     = 1'b1;
    cycle         = 0;
    release_cycle = 0;
    irq_causes    = '0;
    bclk_ratio    = 0;
    void'($value$plusargs("bclk_ratio=%d", bclk_ratio));
    if (bclk_ratio != 0) adc.set_rate(CorePeriod * bclk_ratio);
    fork
      begin
        #(CorePeriod / 8);
        rst_n     = 1'b0;
        tdm_rst_n = 1'b0;
      end
    join_none
    forever #(CorePeriod / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DESIGN
  eu_uam_rx #(
      .Cfg      (Cfg),
      .apb_req_t(eu_apb_req_t),
      .apb_rsp_t(eu_apb_rsp_t),
      .axi_req_t(eu_axi_req_t),
      .axi_rsp_t(eu_axi_rsp_t),
      .mem_req_t(eu_mem_req_t),
      .mem_rsp_t(eu_mem_rsp_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tdm_bclk_i (tdm_bclk),
      .tdm_rst_ni (tdm_rst_n),
      .tdm_fsync_i(tdm_fsync),
      .tdm_data_i (tdm_data),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp),
      .irq_o      (irq)
  );

  // MODELS
  eu_tb_tdm_drv #(
      .NumLines(Cfg.NumTdmLines)
  ) adc (
      .bclk_o (tdm_bclk),
      .fsync_o(tdm_fsync),
      .data_o (tdm_data)
  );

  eu_tb_apb_host host (
      .clk_i    (clk),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  // The memory shares the core reset, as the AXI reset of both ends.
  eu_tb_axi_mem mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  eu_tb_proto_chk proto (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  eu_tb_cpl_chk cpl (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_i    (irq)
  );

  eu_tb_watchdog #(.DefaultLimit(WatchdogCycles)) watchdog (.clk_i(clk));

  // CAPTURED FRAMES
  // ADC frames sent while CTRL.CAPTURE_EN is set, the time base of the memory model's ring tags.
  logic            capture_on;
  longint unsigned frames_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_on = 1'b0;
    end else if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready &&
                 !apb_rsp.pslverr && apb_req.paddr == EuRegCtrl) begin
      capture_on = apb_req.pwdata[EuCtrlCaptureEnLsb];
    end
    if (capture_on) mem.source_frames += adc.frames_total - frames_before;
    frames_before = adc.frames_total;
  end

  // RESETS
  task automatic start_up(input int unsigned cycles = 20);
    rst_n     = 1'b0;
    tdm_rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    repeat (2) @(posedge tdm_bclk);
    @(negedge tdm_bclk);
    tdm_rst_n = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
  endtask

  // Leaves the caller on the rising edge where the reset is released, so an access
  // started at once has its setup phase in the first cycle out of reset.
  task automatic core_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
  endtask

  task automatic tdm_reset(input int unsigned bit_clocks);
    @(negedge tdm_bclk);
    tdm_rst_n = 1'b0;
    repeat (bit_clocks) @(negedge tdm_bclk);
    tdm_rst_n = 1'b1;
  endtask

  // CONFIGURATION FILE
  // Lines: W addr data | E addr data | R addr value mask | T table bank index data |
  // X table bank index data (expects PSLVERR) | M addr word128 | C result rule |
  // O desc addr bytes | P desc addr bytes | G addr log2
  task automatic run_config(input string path);
    int                      fd;
    int                      code;
    string                   op;
    logic            [ 39:0] addr;
    logic            [ 31:0] data;
    logic            [ 31:0] mask;
    logic            [127:0] word;
    int unsigned             table_id;
    int unsigned             bank;
    int unsigned             index;
    longint unsigned         bytes;
    logic                    slverr;
    logic            [ 31:0] status;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "env: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", op);
      if (code != 1) break;
      case (op)
        "W": begin
          code = $fscanf(fd, "%h %h", addr, data);
          if (code != 2) $fatal(1, "env: bad W line in %s", path);
          host.write_ok(addr[11:0], data);
        end
        "E": begin
          code = $fscanf(fd, "%h %h", addr, data);
          if (code != 2) $fatal(1, "env: bad E line in %s", path);
          host.write_expect_error(addr[11:0], data);
        end
        "R": begin
          code = $fscanf(fd, "%h %h %h", addr, data, mask);
          if (code != 3) $fatal(1, "env: bad R line in %s", path);
          host.read_expect(addr[11:0], data, mask);
        end
        "T": begin
          code = $fscanf(fd, "%d %d %d %h", table_id, bank, index, data);
          if (code != 4) $fatal(1, "env: bad T line in %s", path);
          host.table_write(table_id[2:0], bank[0], index[13:0], data, slverr);
          if (slverr) begin
            $error("env: table %0d bank %0d word %0d refused", table_id, bank, index);
            host.errors++;
          end
        end
        "X": begin
          code = $fscanf(fd, "%d %d %d %h", table_id, bank, index, data);
          if (code != 4) $fatal(1, "env: bad X line in %s", path);
          host.table_write(table_id[2:0], bank[0], index[13:0], data, slverr);
          if (!slverr) begin
            $error("env: table %0d bank %0d in use but word %0d was accepted", table_id, bank,
                   index);
            host.errors++;
          end
        end
        "M": begin
          code = $fscanf(fd, "%h %h", addr, word);
          if (code != 2) $fatal(1, "env: bad M line in %s", path);
          mem.write_word(addr, word);
        end
        "C": begin
          code = $fscanf(fd, "%h %h", data, mask);
          if (code != 2) $fatal(1, "env: bad C line in %s", path);
          host.commit(status);
          if (status[EuCommitStatusResultLsb+:EuCommitStatusResultWidth] != data[2:0] ||
              status[EuCommitStatusRuleLsb+:EuCommitStatusRuleWidth] != mask[4:0]) begin
            $error("env: commit gave %08h, expected result %0d rule %0d", status, data, mask);
            host.errors++;
          end
        end
        "O": begin
          code = $fscanf(fd, "%d %h %d", index, addr, bytes);
          if (code != 3) $fatal(1, "env: bad O line in %s", path);
          cpl.add_output(int'(index), addr, bytes);
        end
        "P": begin
          code = $fscanf(fd, "%d %h %d", index, addr, bytes);
          if (code != 3) $fatal(1, "env: bad P line in %s", path);
          cpl.add_descriptor(int'(index), addr, bytes);
          mem.watch_completion(addr);
        end
        "G": begin
          code = $fscanf(fd, "%h %d", addr, index);
          if (code != 2) $fatal(1, "env: bad G line in %s", path);
          cpl.set_ring(addr, index);
          mem.set_ring(addr, index);
        end
        default: $fatal(1, "env: unknown configuration line %s", op);
      endcase
    end
    $fclose(fd);
  endtask

  // MEMORY DUMPS
  task automatic dump(input logic [39:0] addr, input int unsigned bytes, input string path);
    int fd;
    fd = $fopen(path, "w");
    for (int unsigned i = 0; i < bytes; i += 16) begin
      $fdisplay(fd, "%032h", mem.read_word(addr + 40'(i)));
    end
    $fclose(fd);
  endtask

  task automatic run_dumps(input string path);
    int                 fd;
    logic        [39:0] addr;
    int unsigned        bytes;
    string              name;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "env: cannot open %s", path);
    while ($fscanf(fd, "%h %d %s", addr, bytes, name) == 3) dump(addr, bytes, name);
    $fclose(fd);
  endtask

  // INTERRUPTS
  // Clears every pending cause and tells the completion checker about job-done ones.
  task automatic service_irq(output logic [31:0] causes);
    host.read_ok(EuRegIrqStatus, causes);
    if (causes != 0) host.write_ok(EuRegIrqStatus, causes);
    if (causes[EuIrqStatusJobDoneLsb]) cpl.job_done_irq();
  endtask

  // Waits until the descriptor head has passed jobs entries, serving interrupts meanwhile.
  task automatic wait_jobs(input logic [15:0] jobs, input longint unsigned limit,
                           output bit reached);
    logic [31:0] causes;
    logic [31:0] head;
    longint unsigned start;
    head    = '0;
    start   = cycle;
    reached = 1'b0;
    while (cycle - start < limit) begin
      for (int i = 0; i < 2000 && !irq; i++) @(posedge clk);
      if (irq) begin
        service_irq(causes);
        irq_causes |= causes;
      end
      host.read_ok(EuRegDescHead, head);
      if (head[EuDescHeadIndexLsb+:EuDescHeadIndexWidth] >= jobs) begin
        $display("env: descriptor head at %0d, word %08h", jobs, head);
        reached = 1'b1;
        return;
      end
    end
  endtask

  // Core cycles until the ADC model has played the rest of its file.
  function automatic longint unsigned stimulus_cycles_left();
    longint unsigned frames;
    frames = longint'(adc.frames.size()) - longint'(adc.next_frame);
    return longint'(real'(frames) * 128.0 * adc.half_period / CorePeriod);
  endfunction

  // Stops capture so the ring writer goes quiet, lets open bursts finish, then prints the verdict.
  task automatic finish(input bit checks_held);
    if (rst_n) host.write_ok(EuRegCtrl, '0);
    adc.stop();
    for (int i = 0; i < 20000 && proto.open_transactions() != 0; i++) @(posedge clk);
    if (proto.open_transactions() != 0) begin
      $display("env: %0d AXI transactions still open", proto.open_transactions());
      checks_held = 1'b0;
    end
    $display("env: %0d cycles, AXI %0d writes %0d reads, %0d R stall cycles, %0d W stall cycles",
             cycle, proto.aw_count, proto.ar_count, proto.r_stall_cycles, proto.w_stall_cycles);
    $display(
        "env: errors host %0d protocol %0d ordering %0d, %0d write-backs, %0d ring frames read",
        host.errors, proto.errors, cpl.errors, cpl.writebacks_done, cpl.ring_frames_read);
    $display(
        "env: ring tags %0d jobs with %0d beats checked, %0d jobs failed, %0d beats unchecked",
        mem.ring_jobs_checked, mem.ring_beats_checked, mem.ring_errors, mem.ring_beats_pending());
    if (mem.ring_beats_pending() != 0) checks_held = 1'b0;
    if (checks_held && error_count() == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  function automatic int unsigned error_count();
    return host.errors + proto.errors + cpl.errors + mem.ring_errors;
  endfunction

endmodule
