// Block scheduling, completion order, abort, watchdog and AXI errors against stub stages.
bit              running = selected("seq_sched");

status_e         expected                        [$];
int unsigned     expected_blocks                 [$];
int unsigned     jobs;
longint unsigned frame = 64'd1_000_000;

// The abort must be held until every stage is idle.
logic            job_abort_seen = 1'b0;
always @(posedge clk)
  if (running) begin
    job_abort_seen <= job_abort;
    if (rst_n && job_abort_seen && !job_abort && (stage_busy != '0 || cmd_valid != '0)) begin
      fail("abort released while a stage still works");
    end
  end

task automatic run_packet(input int unsigned nblk, input logic [31:0] watchdog);
  mode.nblk         = 16'(nblk);
  mode.job_watchdog = watchdog;
  send_packet(jobs[0], frame);
  frame += 64'd50_000;
  jobs++;
endtask

task automatic wait_comb_blocks(input int unsigned count);
  int n;
  n = 0;
  while (u_comb.accepted < count && n < 100_000) begin
    @(posedge clk);
    n++;
  end
endtask

initial
  if (running) begin
    int unsigned nblk;
    int unsigned comb_before;

    start_test();
    u_watchdog.set_limit(20_000);
    jobs = 0;

    // NORMAL JOBS
    for (int i = 0; i < 8; i++) begin
      nblk = $urandom_range(12, 1);
      set_stub_delays(1, $urandom_range(40, 2));
      run_packet(nblk, 32'd0);
      expected.push_back(StatusOk);
      expected_blocks.push_back(nblk);
      if ($urandom_range(1)) wait_completions(jobs, 100_000);
    end
    wait_completions(jobs, 200_000);

    // A JOB WITHOUT BLOCKS COMPLETES AT ONCE
    run_packet(0, 32'd0);
    expected.push_back(StatusOk);
    expected_blocks.push_back(0);
    wait_completions(jobs, 10_000);

    // ABORT IN MID-JOB, NEXT JOB GOES ON
    set_stub_delays(5, 30);
    comb_before = u_comb.accepted;
    run_packet(20, 32'd0);
    run_packet(3, 32'd0);
    wait_comb_blocks(comb_before + 3);
    wait_cycles($urandom_range(20));
    host_abort <= 1'b1;
    @(posedge clk);
    host_abort <= 1'b0;
    expected.push_back(StatusAborted);
    expected_blocks.push_back(0);
    expected.push_back(StatusOk);
    expected_blocks.push_back(3);
    wait_completions(jobs, 200_000);

    // WATCHDOG
    set_stub_delays(20, 40);
    run_packet(30, 32'd400);
    expected.push_back(StatusTimeout);
    expected_blocks.push_back(0);
    run_packet(2, 32'd0);
    expected.push_back(StatusOk);
    expected_blocks.push_back(2);
    wait_completions(jobs, 200_000);

    // AXI ERROR FROM A STAGE
    set_stub_delays(1, 10);
    u_omp.error_enable = 1'b1;
    u_omp.error_tag    = job_tag_t'(jobs);
    u_omp.error_blk    = 2;
    run_packet(8, 32'd0);
    expected.push_back(StatusAxiError);
    expected_blocks.push_back(0);
    wait_completions(jobs, 200_000);
    u_omp.error_enable = 1'b0;
    run_packet(5, 32'd0);
    expected.push_back(StatusOk);
    expected_blocks.push_back(5);
    wait_completions(jobs, 200_000);

    // RESULTS
    if (cpl_log.size() != expected.size()) begin
      fail($sformatf("%0d completions, expected %0d", cpl_log.size(), expected.size()));
    end
    for (int i = 0; i < cpl_log.size() && i < expected.size(); i++) begin
      if (cpl_log[i].status != expected[i]) begin
        fail($sformatf(
             "job %0d status %s, expected %s", i, cpl_log[i].status.name(), expected[i].name()));
      end
      if (expected[i] == StatusOk && int'(cpl_log[i].blocks) != expected_blocks[i]) begin
        fail($sformatf(
             "job %0d finished %0d blocks, expected %0d", i, cpl_log[i].blocks, expected_blocks[i]
             ));
      end
      if (expected[i] != StatusOk && int'(cpl_log[i].blocks) >= int'(job_log[i].mode.nblk)) begin
        fail($sformatf(
             "stopped job %0d still finished every block (%0d of %0d)",
             i,
             cpl_log[i].blocks,
             job_log[i].mode.nblk
             ));
      end
      if (cpl_log[i].tag != job_tag_t'(i)) fail("completion tags out of order");
    end
    if (irq_count[IrqJobDone] != expected.size()) fail("job done interrupt count");
    if (irq_count[IrqJobError] != 3)
      fail($sformatf("job error interrupts %0d, expected 3", irq_count[IrqJobError]));
    // the pointer follows a release three cycles late
    wait_cycles(5);
    if (protect_valid) fail("claims still held after the last job");
    if (desc_taken != expected.size()) fail("descriptor count");
    if (irq_count[IrqNoDesc] != 0) fail("no-descriptor interrupt with descriptors offered");
    $display("%0d jobs, %0d block commands", cpl_log.size(), commands_total);
    finish_test();
  end
