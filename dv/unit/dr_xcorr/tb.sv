// Unit testbench of the correlation by transforms with the FFT engine and a memory model.
module tb;
  import eu_pkg::*;
  import eu_dr_pkg::*;

  localparam int unsigned Half = 5;
  localparam int unsigned TableDepth = 4096;
  localparam int unsigned RefLatency = 2;
  localparam int unsigned RefReadyPct = 60;
  localparam int unsigned MaxCmds = 16;

  // DUT AND MODELS
  logic                   clk;
  logic                   rst_n;
  logic                   cmd_valid;
  logic                   cmd_ready;
  eu_dr_xcorr_cmd_t       cmd;
  logic                   span_ready;
  logic                   abort;
  logic                   power_valid;
  logic                   power_ready;
  eu_dr_power_t           power;
  logic                   done;
  logic                   error;
  eu_fft_req_t            fft_req_a;
  eu_fft_rsp_t            fft_rsp_a;
  eu_fft_req_t            fft_req_b;
  eu_fft_rsp_t            fft_rsp_b;
  eu_mem_req_t      [1:0] mem_req;
  eu_mem_rsp_t      [1:0] mem_rsp;
  eu_ref_rd_req_t         ref_req;
  eu_ref_rd_rsp_t         ref_rsp;

  eu_dr_xcorr #(
      .Cfg      (EuCfgDefault),
      .cmd_t    (eu_dr_xcorr_cmd_t),
      .power_t  (eu_dr_power_t),
      .fft_req_t(eu_fft_req_t),
      .fft_rsp_t(eu_fft_rsp_t),
      .mem_req_t(eu_mem_req_t),
      .mem_rsp_t(eu_mem_rsp_t),
      .ref_req_t(eu_ref_rd_req_t),
      .ref_rsp_t(eu_ref_rd_rsp_t)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cmd_valid_i  (cmd_valid),
      .cmd_ready_o  (cmd_ready),
      .cmd_i        (cmd),
      .span_ready_i (span_ready),
      .abort_i      (abort),
      .power_valid_o(power_valid),
      .power_ready_i(power_ready),
      .power_o      (power),
      .done_o       (done),
      .error_o      (error),
      .fft_req_o    (fft_req_a),
      .fft_rsp_i    (fft_rsp_a),
      .rd_req_o     (mem_req[0]),
      .rd_rsp_i     (mem_rsp[0]),
      .wr_req_o     (mem_req[1]),
      .wr_rsp_i     (mem_rsp[1]),
      .ref_req_o    (ref_req),
      .ref_rsp_i    (ref_rsp)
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

  eu_tb_watchdog #(.DefaultLimit(1_200_000)) u_watchdog (.clk_i(clk));

  assign fft_req_b = '0;

  initial begin
    clk = 1'b0;
    forever #Half clk = !clk;
  end

  // CASE
  int unsigned        num_cmds;
  int unsigned        len               [       MaxCmds];
  int unsigned        win               [       MaxCmds];
  int unsigned        nf_log2           [       MaxCmds];
  int unsigned        mask              [       MaxCmds];
  int unsigned        post              [       MaxCmds];
  int unsigned        bank              [       MaxCmds];
  addr_t              span_base         [       MaxCmds];
  int unsigned        stride            [       MaxCmds];
  addr_t              spec_base         [       MaxCmds];
  int unsigned        ready_delay       [       MaxCmds];
  int unsigned        abort_delay       [       MaxCmds];
  addr_t              err_low           [       MaxCmds];
  addr_t              err_high          [       MaxCmds];
  int unsigned        ready_pct         [       MaxCmds];
  logic        [15:0] ref_table         [4 * TableDepth];
  int                 errors;
  int                 ref_errors = 0;
  int                 power_errors = 0;
  int                 port_b_errors = 0;
  longint             cycle = 0;
  int                 cur;
  int                 fd;

  task automatic read_case();
    int case_fd;
    int count;
    addr_t address;
    data_t data;
    case_fd = $fopen("case.txt", "r");
    if (case_fd == 0) $fatal(1, "case.txt missing");
    count = $fscanf(case_fd, "%d", num_cmds);
    if (count != 1 || num_cmds > MaxCmds) $fatal(1, "case.txt: bad command count");
    for (int i = 0; i < int'(num_cmds); i++) begin
      count = $fscanf(
          case_fd,
          "%d %d %d %d %d %d %h %d %h %d %d %h %h %d",
          len[i],
          win[i],
          nf_log2[i],
          mask[i],
          post[i],
          bank[i],
          span_base[i],
          stride[i],
          spec_base[i],
          ready_delay[i],
          abort_delay[i],
          err_low[i],
          err_high[i],
          ready_pct[i]
      );
      if (count != 14) $fatal(1, "case.txt: command %0d unparsed", i);
    end
    $fclose(case_fd);
    $readmemh("ref.hex", ref_table);
    case_fd = $fopen("mem.hex", "r");
    if (case_fd == 0) $fatal(1, "mem.hex missing");
    while ($fscanf(
        case_fd, "%h %h", address, data
    ) == 2) begin
      u_mem.write_word(address, data);
    end
    $fclose(case_fd);
  endtask

  // REFERENCE PORT
  // Answers come RefLatency cycles after the request is taken, and ready is random.
  logic [15:0] ref_pipe_data  [RefLatency];
  logic        ref_pipe_valid [RefLatency];
  logic        ref_ready_roll;

  always_ff @(posedge clk) ref_ready_roll <= ($urandom % 100) < RefReadyPct;

  always_comb begin
    ref_rsp       = '0;
    ref_rsp.ready = ref_req.valid && ref_ready_roll;
    ref_rsp.valid = ref_pipe_valid[RefLatency-1];
    ref_rsp.re    = ref_pipe_data[RefLatency-1][7:0];
    ref_rsp.im    = ref_pipe_data[RefLatency-1][15:8];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RefLatency; i++) ref_pipe_valid[i] <= 1'b0;
    end else begin
      ref_pipe_valid[0] <= ref_rsp.ready;
      ref_pipe_data[0]  <= ref_table[{ref_req.post, ref_req.bank, ref_req.addr}];
      for (int i = 1; i < RefLatency; i++) begin
        ref_pipe_valid[i] <= ref_pipe_valid[i-1];
        ref_pipe_data[i]  <= ref_pipe_data[i-1];
      end
      if (ref_rsp.ready && (ref_req.post != post[cur][0] || ref_req.bank != bank[cur][0]
                            || 32'(ref_req.addr) >= len[cur])) begin
        $display("ERROR: command %0d reads reference %0d of table %0d bank %0d", cur, ref_req.addr,
                 ref_req.post, ref_req.bank);
        ref_errors++;
      end
    end
  end

  // POWERS
  int unsigned power_pct;
  bit          aborted;

  always_ff @(posedge clk) begin
    cycle       <= cycle + 1;
    power_ready <= ($urandom % 100) < power_pct;
    if (rst_n && power_valid && power_ready) begin
      $fdisplay(fd, "P %0d %0d %0d %0d %0d %0d", cur, power.lag, power.first, power.last,
                power.exp, power.mant);
      if (aborted) begin
        $display("ERROR: command %0d power after abort", cur);
        power_errors++;
      end
    end
  end

  // SEQUENCE
  initial begin
    longint start_cycle;
    longint ready_cycle;
    int     dones;
    errors     = 0;
    cur        = 0;
    power_pct  = 100;
    aborted    = 1'b0;
    rst_n      = 1'b0;
    cmd_valid  = 1'b0;
    cmd        = '0;
    span_ready = 1'b0;
    abort      = 1'b0;
    read_case();
    fd = $fopen("result.txt", "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    for (int i = 0; i < int'(num_cmds); i++) begin
      cur       = i;
      power_pct = ready_pct[i];
      u_mem.clear_error_ranges();
      if (err_high[i] != '0) u_mem.add_error_range(err_low[i], err_high[i], 2'd2);

      @(negedge clk);
      cmd_valid       = 1'b1;
      cmd.post        = post[i][0];
      cmd.bank        = bank[i][0];
      cmd.len         = 13'(len[i]);
      cmd.win         = 12'(win[i]);
      cmd.nf_log2     = 4'(nf_log2[i]);
      cmd.chan_mask   = ch_mask_t'(mask[i]);
      cmd.span_base   = span_base[i];
      cmd.span_stride = stride[i];
      cmd.spec_base   = spec_base[i];
      if (cmd.nf_log2 != eu_refine_nf_log2(cmd.len, cmd.win)) begin
        $display("ERROR: command %0d transform size %0d differs from eu_refine_nf_log2", i,
                 nf_log2[i]);
        errors++;
      end
      do @(posedge clk); while (!cmd_ready);
      start_cycle = cycle;
      @(negedge clk);
      cmd_valid   = 1'b0;
      cmd         = '0;

      // span ready, abort and done
      dones       = 0;
      ready_cycle = -1;
      while (dones == 0) begin
        if (cycle - start_cycle >= longint'(ready_delay[i]) && !span_ready) begin
          span_ready  = 1'b1;
          ready_cycle = cycle;
        end
        if (abort_delay[i] != 0 && cycle - start_cycle == longint'(abort_delay[i])) begin
          abort   = 1'b1;
          aborted = 1'b1;
          $fdisplay(fd, "A %0d", i);
        end else begin
          abort = 1'b0;
        end
        @(posedge clk);
        if (done) begin
          dones++;
          $fdisplay(fd, "D %0d %0d %0d %0d", i, error, cycle - start_cycle,
                    (ready_cycle < 0) ? -1 : cycle - ready_cycle);
          $display("command %0d: done, error %0d, %0d cycles, %0d after span ready", i, error,
                   cycle - start_cycle, (ready_cycle < 0) ? -1 : cycle - ready_cycle);
          if (u_mem.total_outstanding() != 0) begin
            $display("ERROR: command %0d done with %0d bursts outstanding", i,
                     u_mem.total_outstanding());
            errors++;
          end
        end
        @(negedge clk);
      end
      abort      = 1'b0;
      span_ready = 1'b0;
      repeat (20) begin
        @(posedge clk);
        if (done) begin
          $display("ERROR: command %0d second done", i);
          errors++;
        end
      end
      aborted = 1'b0;
    end

    $fclose(fd);
    errors += ref_errors + power_errors + port_b_errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // FFT PORT B stays idle, so no result may reach it.
  always_ff @(posedge clk) begin
    if (rst_n && fft_rsp_b.out_valid) begin
      $display("ERROR: result on the idle FFT port");
      port_b_errors++;
    end
  end

endmodule
