// Job queue, packet status marking, channel exclusion, claims at drop and timeout, bank use, drop count.
bit              running = selected("seq_queue");

status_e         expected                        [$];
ch_mask_t        expected_mask                   [$];
longint unsigned frame = 64'd1_000_000;
int unsigned     margin;

task automatic next_frame();
  frame += 64'd30_000;
endtask

task automatic pulse_drop(input longint unsigned index);
  @(posedge clk);
  ring_drop       <= 1'b1;
  ring_drop_index <= FrameIdxWidth'(index);
  @(posedge clk);
  ring_drop <= 1'b0;
endtask

// A new claim needs its reach division before the pointer takes it.
localparam int ClaimLatency = 50;

// DROP COUNT
// Every lost packet counts, and a cycle with a drop also raises IrqQueueFull once.
int unsigned drop_total = 0;

always @(posedge clk)
  if (running) begin
    if (rst_n) begin
      drop_total <= drop_total + drops;
      if ((drops != 0) != irq[IrqQueueFull]) fail("drop count and IrqQueueFull disagree");
    end
  end

task automatic check_drops(input int unsigned count);
  if (drop_total != count) fail($sformatf("%0d packets dropped, expected %0d", drop_total, count));
endtask

// The fifth packet of a full queue closes in the cycle of a DetDrop, so two packets are lost
// in one cycle. The close ends one cycle after the estimator's done.
task automatic close_with_detector_drop(input logic pkt, input longint unsigned start_frame);
  send_event(DetPreamble, pkt, TimeWidth'({start_frame, 8'h00}));
  wait_cycles(2);
  send_event(DetPostamble, pkt, TimeWidth'({start_frame + longint'(mode.l_nom), 8'h00}));
  do
    @(negedge clk);
  while (!(u_dut.u_pkt_track.close_state == 2'd1 && u_dut.est_done && !u_dut.est_for_job));
  @(posedge clk);
  det_evt       <= '0;
  det_evt.valid <= 1'b1;
  det_evt.kind  <= DetDrop;
  @(posedge clk);
  det_evt.valid <= 1'b0;
  @(negedge clk);
  if (drops != 2'd2) fail($sformatf("full-queue close beside a DetDrop counted %0d", drops));
  wait_cycles(300);
endtask

task automatic check_irq(input irq_bit_e cause, input int unsigned count);
  if (irq_count[cause] != count) begin
    fail($sformatf("%s interrupts %0d, expected %0d", cause.name(), irq_count[cause], count));
  end
endtask

initial
  if (running) begin
    bank_use_t banks;

    start_test();
    u_watchdog.set_limit(20_000);
    margin = (int'(mode.rs_taps) + 1) / 2 + 4;

    // FOUR JOBS QUEUED, FIFTH DROPPED
    desc_avail = 1'b0;
    for (int i = 0; i < 5; i++) begin
      mode.rs_bank = i[0];
      if (i < 4) send_packet(i[0], frame);
      else close_with_detector_drop(i[0], frame);
      if (i < 4) begin
        expected.push_back(StatusOk);
        expected_mask.push_back(8'hff);
      end
      next_frame();
    end
    wait_cycles(10);
    check_irq(IrqQueueFull, 1);
    check_drops(2);
    check_irq(IrqNoDesc, 1);
    if (!protect_valid || !claims_held) fail("no claim held with four jobs queued");
    if (protect_ptr != FrameIdxWidth'(64'd1_000_000 - margin)) begin
      fail($sformatf(
           "protection pointer %0d, expected the oldest claim %0d", protect_ptr, 1_000_000 - margin
           ));
    end
    banks = '0;
    banks[TblRsProto] = 2'b11;
    banks[TblPreamble][0] = 1'b1;
    banks[TblPostamble][0] = 1'b1;
    banks[TblMap][0] = 1'b1;
    banks[TblDdcFir][0] = 1'b1;
    if (bank_use != banks) fail($sformatf("bank use %h, expected %h", bank_use, banks));
    desc_avail = 1'b1;
    wait_completions(4, 50_000);
    wait_cycles(10);
    if (protect_valid || claims_held) fail("a claim is left after the queue emptied");
    if (bank_use != '0) fail("banks still marked in use");

    // TIMEOUT: JOB WITHOUT PROCESSING, CLAIM RELEASED AT ONCE
    desc_avail = 1'b0;
    send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
    wait_cycles(ClaimLatency);
    if (!protect_valid) fail("open packet holds no claim");
    send_event(DetTimeout, 1'b0, TimeWidth'({frame + 64'd20_300, 8'h00}));
    wait_cycles(20);
    if (protect_valid) fail("timeout packet kept its claim");
    desc_avail = 1'b1;
    expected.push_back(StatusNoPostamble);
    expected_mask.push_back(8'hff);
    wait_completions(5, 10_000);
    check_irq(IrqNoPost, 1);
    next_frame();

    // OVERRUN INSIDE THE CLAIM, DROP BEFORE IT IGNORED
    send_event(DetPreamble, 1'b1, TimeWidth'({frame, 8'h00}));
    wait_cycles(5);
    pulse_drop(frame - 64'd5_000);
    send_event(DetPostamble, 1'b1, TimeWidth'({frame + 64'(mode.l_nom), 8'h00}));
    wait_cycles(300);
    expected.push_back(StatusOk);
    expected_mask.push_back(8'hff);
    next_frame();

    send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
    pulse_drop(frame + 64'd100);
    send_event(DetPostamble, 1'b0, TimeWidth'({frame + 64'(mode.l_nom), 8'h00}));
    wait_cycles(300);
    expected.push_back(StatusOverrun);
    expected_mask.push_back(8'hff);
    next_frame();

    send_event(DetPreamble, 1'b1, TimeWidth'({frame, 8'h00}));
    @(posedge clk);
    ring_error <= 1'b1;
    @(posedge clk);
    ring_error <= 1'b0;
    send_event(DetPostamble, 1'b1, TimeWidth'({frame + 64'(mode.l_nom), 8'h00}));
    wait_cycles(300);
    expected.push_back(StatusOverrun);
    expected_mask.push_back(8'hff);
    next_frame();
    wait_completions(8, 20_000);
    check_irq(IrqOverrun, 2);

    // CAPTURE GAP
    send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
    @(posedge clk);
    health.gap <= 1'b1;
    wait_cycles(3);
    health.gap <= 1'b0;
    send_event(DetPostamble, 1'b0, TimeWidth'({frame + 64'(mode.l_nom), 8'h00}));
    wait_cycles(300);
    expected.push_back(StatusCaptureGap);
    expected_mask.push_back(8'hff);
    next_frame();
    wait_completions(9, 20_000);
    check_irq(IrqCaptureGap, 1);

    // FLAGGED CHANNEL LEAVES THE MASK, A LATER FLAG DOES NOT
    mode.hydro_mask = 8'h7f;
    send_event(DetPreamble, 1'b1, TimeWidth'({frame, 8'h00}));
    @(posedge clk);
    health.dead[3] <= 1'b1;
    @(posedge clk);
    health.dead[3] <= 1'b0;
    send_event(DetPostamble, 1'b1, TimeWidth'({frame + 64'(mode.l_nom), 8'h00}));
    @(posedge clk);
    health.clip[5] <= 1'b1;
    @(posedge clk);
    health.clip[5] <= 1'b0;
    wait_cycles(300);
    expected.push_back(StatusOk);
    expected_mask.push_back(8'h77);
    next_frame();
    wait_completions(10, 20_000);
    check_irq(IrqHealth, 2);

    // SNAPSHOT TAKEN AT THE PREAMBLE
    mode.hydro_mask = 8'hff;
    mode.nblk       = 16'd3;
    send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
    mode.nblk <= 16'd6;
    send_event(DetPostamble, 1'b0, TimeWidth'({frame + 64'd20_000, 8'h00}));
    wait_cycles(300);
    expected.push_back(StatusOk);
    expected_mask.push_back(8'hff);
    next_frame();
    wait_completions(11, 20_000);
    if (job_log[$].mode.nblk != 16'd3)
      fail($sformatf(
           "mode snapshot not taken at the preamble (%0d blocks, %0d jobs)",
           job_log[$].mode.nblk,
           job_log.size()
           ));
    if (cpl_log[$].blocks != 16'd3) fail("snapshot block count not used");

    // QUEUED JOB HIT BY A DROP INSIDE ITS RANGE
    commit_ptr = '0;
    send_packet(1'b1, frame);
    pulse_drop(frame + 64'd1_500);
    expected.push_back(StatusOverrun);
    expected_mask.push_back(8'hff);
    wait_completions(12, 20_000);
    commit_ptr = 48'h7fff_ffff_ffff;
    next_frame();

    // DETECTOR DROP
    send_event(DetDrop, 1'b0, '0);
    wait_cycles(5);
    check_irq(IrqQueueFull, 2);
    check_drops(3);

    // PREAMBLE ON A BUSY SLOT REFUSED
    send_event(DetPreamble, 1'b0, TimeWidth'({frame, 8'h00}));
    wait_cycles(20);
    send_event(DetPreamble, 1'b0, TimeWidth'({frame + 64'd900, 8'h00}));
    wait_cycles(5);
    check_irq(IrqQueueFull, 3);
    check_drops(4);

    // DESCRIPTOR ERROR HALTS THE START
    desc_error = 1'b1;
    send_event(DetPostamble, 1'b0, TimeWidth'({frame + 64'(mode.l_nom), 8'h00}));
    for (int i = 0; i < 400; i++) begin
      @(posedge clk);
      if (job_active || desc_take) begin
        fail("job started during a descriptor error");
        break;
      end
    end
    desc_error = 1'b0;
    expected.push_back(StatusOk);
    expected_mask.push_back(8'hff);
    wait_completions(13, 20_000);
    if (job_log[$].t_pre != TimeWidth'({frame, 8'h00}))
      fail("refused preamble replaced the open one");
    next_frame();

    // RESULTS
    if (cpl_log.size() != expected.size()) begin
      fail($sformatf("%0d completions, expected %0d", cpl_log.size(), expected.size()));
    end
    for (int i = 0; i < cpl_log.size() && i < expected.size(); i++) begin
      if (cpl_log[i].status != expected[i]) begin
        fail($sformatf(
             "job %0d status %s, expected %s", i, cpl_log[i].status.name(), expected[i].name()));
      end
      if (cpl_log[i].chan_mask != expected_mask[i]) begin
        fail($sformatf(
             "job %0d channel mask %h, expected %h", i, cpl_log[i].chan_mask, expected_mask[i]));
      end
      if (expected[i] != StatusOk && cpl_log[i].blocks != '0)
        fail("job with a bad status was processed");
    end
    check_irq(IrqJobDone, expected.size());
    check_irq(IrqJobError, 5);
    wait_cycles(10);
    if (protect_valid) fail("claim left at the end");
    finish_test();
  end
