// Core reset in the middle of a job, then a packet whose preamble arrives in the first cycle after reset.
bit running = selected("seq_reset");

bit in_reset_window = 1'b0;

// Nothing is offered during reset or in the first cycle after it.
always @(posedge clk)
  if (running) begin
    if (in_reset_window) begin
      if (cmd_valid != '0 || cpl_valid || desc_take || protect_valid || job_active || irq != '0) begin
        fail("output active across reset");
      end
    end
  end

initial
  if (running) begin
    longint unsigned frame;
    int unsigned comb_before;

    start_test();
    u_watchdog.set_limit(9_000);
    frame = 64'd500_000;

    // JOB IN FLIGHT WITH A SECOND ONE QUEUED
    set_stub_delays(5, 30);
    mode.nblk   = 16'd40;
    comb_before = u_comb.accepted;
    send_packet(1'b0, frame);
    send_packet(1'b1, frame + 64'd30_000);
    while (u_comb.accepted < comb_before + 2) @(posedge clk);
    wait_cycles($urandom_range(15));

    // RESET, PREAMBLE IN THE FIRST CYCLE AFTER IT
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(2);
    in_reset_window = 1'b1;
    wait_cycles(2);
    rst_n <= 1'b1;
    // The sequencer leaves reset on the first edge after rst_ni rises (specification, Clocks and
    // resets), so its first cycle out of reset follows that edge.
    @(posedge clk);
    det_evt       <= '0;
    det_evt.valid <= 1'b1;
    det_evt.kind  <= DetPreamble;
    det_evt.pkt   <= 1'b1;
    det_evt.t     <= TimeWidth'({frame + 64'd60_000, 8'h00});
    @(posedge clk);
    det_evt.valid <= 1'b0;
    @(posedge clk);
    in_reset_window = 1'b0;
    begin
      int unsigned completions_at_reset;
      completions_at_reset = cpl_done_count;
      // a later mode change must not reach the open packet
      mode.nblk = 16'd5;
      // the claim follows the reach division
      wait_cycles(50);
      if (!protect_valid) fail("packet opened right after reset holds no claim");
      send_event(DetPostamble, 1'b1, TimeWidth'({frame + 64'd60_000 + 64'(mode.l_nom), 8'h00}));
      wait_completions(completions_at_reset + 1, 50_000);
    end

    // RESULTS
    if (cpl_log.size() != 1)
      fail($sformatf("%0d completions, expected only the one after reset", cpl_log.size()));
    else begin
      if (cpl_log[$].status != StatusOk) fail("job after reset did not finish cleanly");
      if (cpl_log[$].blocks != 16'd40)
        fail($sformatf("job after reset finished %0d blocks", cpl_log[$].blocks));
    end
    wait_cycles(10);
    if (protect_valid) fail("claim left after the job");
    finish_test();
  end
