// No-descriptor interrupt raised once for every job that waits at the head of the queue.
bit running = selected("seq_nodesc");

longint unsigned frame = 64'd2_000_000;
int unsigned expected_nodesc = 0;

task automatic next_frame();
  frame += 64'd30_000;
endtask

task automatic check_nodesc(input string step);
  if (irq_count[IrqNoDesc] != expected_nodesc) begin
    fail($sformatf(
         "%s: %0d no-descriptor interrupts, expected %0d",
         step,
         irq_count[IrqNoDesc],
         expected_nodesc
         ));
  end
endtask

initial
  if (running) begin
    int unsigned taken;

    start_test();
    u_watchdog.set_limit(12_000);
    set_stub_delays(1, 8);

    // FIRST JOB WAITS
    desc_avail = 1'b0;
    send_packet(1'b0, frame);
    next_frame();
    wait_cycles(200);
    expected_nodesc++;
    check_nodesc("first wait");
    if (job_active) fail("job started with no descriptor");
    wait_cycles($urandom_range(50, 500));
    check_nodesc("first wait held");
    desc_avail = 1'b1;
    wait_completions(1, 20_000);

    // DESCRIPTOR READY, NO INTERRUPT
    send_packet(1'b1, frame);
    next_frame();
    wait_completions(2, 20_000);
    check_nodesc("job with a descriptor");

    // LATER JOB WAITS AGAIN
    desc_avail = 1'b0;
    send_packet(1'b0, frame);
    next_frame();
    wait_cycles(200);
    expected_nodesc++;
    check_nodesc("second wait");
    desc_avail = 1'b1;
    wait_completions(3, 20_000);
    check_nodesc("after the second wait");

    // QUEUED JOB REACHES THE HEAD WITH NO DESCRIPTOR
    // Only one descriptor is offered, so the second job waits behind a running one.
    mode.nblk  = 16'd12;
    desc_avail = 1'b0;
    send_packet(1'b1, frame);
    next_frame();
    send_packet(1'b0, frame);
    next_frame();
    expected_nodesc++;
    check_nodesc("two jobs queued");
    taken = desc_taken;
    desc_avail = 1'b1;
    wait (desc_taken == taken + 1);
    @(negedge clk);
    desc_avail = 1'b0;
    wait_completions(4, 20_000);
    wait_cycles(100);
    expected_nodesc++;
    check_nodesc("queued job at the head");
    if (job_active) fail("queued job started with no descriptor");
    desc_avail = 1'b1;
    wait_completions(5, 20_000);
    wait_cycles(20);
    check_nodesc("end");

    // RESULTS
    if (cpl_log.size() != 5) fail($sformatf("%0d completions, expected 5", cpl_log.size()));
    foreach (cpl_log[i]) begin
      if (cpl_log[i].status != StatusOk)
        fail($sformatf("job %0d status %s", i, cpl_log[i].status.name()));
    end
    if (irq_count[IrqJobDone] != 5)
      fail($sformatf("%0d job done interrupts, expected 5", irq_count[IrqJobDone]));
    finish_test();
  end
