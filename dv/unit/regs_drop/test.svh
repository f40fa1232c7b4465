// Drop counters: random and simultaneous events, two packets in a cycle, read-only access, reset and saturation.
bit running = selected("regs_drop");

// NARROW COUNTERS
// The register counters would need 2^32 events to saturate, so saturation is run on narrow
// instances of the same counter module. Step 3 in five bits stops one short of the maximum.
localparam int unsigned NarrowWidth = 8;
localparam int unsigned NarrowMax = (1 << NarrowWidth) - 1;
localparam int unsigned OddWidth = 5;
localparam int unsigned OddStep = 3;

logic                     narrow_event = 1'b0;
logic   [            1:0] narrow_count = 2'd0;
logic   [NarrowWidth-1:0] narrow_frames;
logic   [NarrowWidth-1:0] narrow_packets;
logic   [NarrowWidth-1:0] narrow_counted;
logic   [   OddWidth-1:0] odd_count;
logic   [   OddWidth-1:0] odd_counted;

// EVENT MODEL
// Every cycle out of reset adds eight frames for a ring drop and one for each packet lost.
// The unit leaves reset one edge after rst_ni (specification, Clocks and resets), so the
// model follows the unit's own reset.
longint                   frames_model = 0;
longint                   packets_model = 0;
int                       both_cycles = 0;
int                       double_cycles = 0;

always @(posedge clk or negedge u_dut.rst_n)
  if (running) begin
    if (!u_dut.rst_n) begin
      frames_model  <= 0;
      packets_model <= 0;
    end else begin
      if (ring_drop) frames_model <= frames_model + 8;
      packets_model <= packets_model + packet_drop;
      if (ring_drop && packet_drop != 0) both_cycles <= both_cycles + 1;
      if (packet_drop == 2) double_cycles <= double_cycles + 1;
    end
  end

// A packet drop is one packet or, in a third of the cycles, two.
task automatic drive_events(input int cycles, input int ring_percent, input int packet_percent);
  for (int i = 0; i < cycles; i++) begin
    @(negedge clk);
    ring_drop   = $urandom_range(0, 99) < ring_percent;
    packet_drop = 2'd0;
    if ($urandom_range(0, 99) < packet_percent) begin
      packet_drop = ($urandom_range(0, 2) == 0) ? 2'd2 : 2'd1;
    end
  end
  @(negedge clk);
  ring_drop   = 1'b0;
  packet_drop = 2'd0;
endtask

task automatic expect_counts(input string what);
  read_expect({what, ": DROP_FRAMES"}, EuRegDropFrames, 32'(frames_model));
  read_expect({what, ": DROP_PACKETS"}, EuRegDropPackets, 32'(packets_model));
endtask

// A pulse in the write's access phase still counts, and the write is refused.
task automatic write_during_pulse(input logic [11:0] addr, input string what);
  logic err_flag;
  fork
    apb_write(addr, 32'h0, err_flag);
    begin
      @(negedge clk);
      @(negedge clk);
      ring_drop   = 1'b1;
      packet_drop = 2'd2;
      @(negedge clk);
      ring_drop   = 1'b0;
      packet_drop = 2'd0;
    end
  join
  expect_eq({what, " write refused"}, err_flag, 1);
endtask

logic [31:0] data;
logic        err_flag;
int          step_model;
int          packet_step_model;
int          odd_model;
int          counted_model;
int          odd_counted_model;

initial
  if (running) begin
    read_seed();
    reset_dut();

    // RESET VALUES
    expect_counts("after reset");
    expect_eq("narrow counters after reset", {narrow_frames, narrow_packets, odd_count}, 0);

    // RANDOM EVENTS
    // Sparse, dense and back-to-back pulses, with the two inputs often in the same cycle.
    drive_events($urandom_range(20, 60), 10, 10);
    expect_counts("sparse events");
    drive_events($urandom_range(100, 300), 50, 50);
    expect_counts("dense events");
    drive_events($urandom_range(20, 80), 100, 100);
    expect_counts("events in every cycle");
    drive_events($urandom_range(50, 150), 70, 0);
    expect_counts("ring drops alone");
    drive_events($urandom_range(50, 150), 0, 70);
    expect_counts("packet drops alone");
    expect_eq("cycles with both events", both_cycles > 20, 1);
    expect_eq("cycles with two packet drops", double_cycles > 20, 1);

    // TWO DROPS IN ONE CYCLE
    // A packet closed into a full queue and a DetDrop in the same cycle count as two.
    begin
      logic [31:0] start_count;
      read_ok(EuRegDropPackets, start_count);
      @(negedge clk);
      packet_drop = 2'd2;
      @(negedge clk);
      packet_drop = 2'd0;
      read_expect("two drops in one cycle", EuRegDropPackets, start_count + 32'd2);
      @(negedge clk);
      packet_drop = 2'd1;
      @(negedge clk);
      packet_drop = 2'd2;
      @(negedge clk);
      packet_drop = 2'd0;
      read_expect("one drop, then two", EuRegDropPackets, start_count + 32'd5);
    end

    // READ-ONLY ACCESS
    apb_write(EuRegDropFrames, 32'hFFFF_FFFF, err_flag);
    expect_eq("DROP_FRAMES write refused", err_flag, 1);
    apb_write(EuRegDropPackets, 32'h0000_0000, err_flag);
    expect_eq("DROP_PACKETS write refused", err_flag, 1);
    expect_counts("after refused writes");
    write_during_pulse(EuRegDropFrames, "DROP_FRAMES with a pulse");
    write_during_pulse(EuRegDropPackets, "DROP_PACKETS with a pulse");
    expect_counts("after writes during pulses");

    // READS WHILE COUNTING
    // A read samples the counter in its access cycle, so the value lies between the counts
    // before and after it.
    for (int i = 0; i < 20; i++) begin
      longint start_count;
      @(negedge clk);
      start_count = frames_model;
      fork
        read_ok(EuRegDropFrames, data);
        drive_events(4, 60, 60);
      join
      @(negedge clk);
      checks++;
      if (longint'(data) < start_count || longint'(data) > frames_model || data[2:0] != 3'd0) begin
        errors++;
        $display("MISMATCH: DROP_FRAMES read %0d while counting from %0d to %0d", data,
                 start_count, frames_model);
      end
    end
    expect_counts("after reads while counting");

    // RESET
    // An asynchronous reset in a pulse train clears both counters, and the pulses after its
    // release count from zero.
    fork
      drive_events(60, 50, 50);
      begin
        repeat (20) @(posedge clk);
        #2 rst_n = 1'b0;
        #1;
        expect_eq("DROP_FRAMES as the reset falls", u_dut.drop_frames, 0);
        expect_eq("DROP_PACKETS as the reset falls", u_dut.drop_packets, 0);
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
      end
    join
    expect_eq("events after the reset", frames_model > 0 && packets_model > 0, 1);
    expect_counts("after a reset in a pulse train");
    drive_events($urandom_range(20, 60), 40, 40);
    expect_counts("counting after the reset");

    // SATURATION
    // Every cycle is checked against min(count + step, maximum) until well past saturation.
    reset_dut();
    step_model = 0;
    packet_step_model = 0;
    odd_model = 0;
    counted_model = 0;
    odd_counted_model = 0;
    for (int i = 0; i < 2 * NarrowMax + 8; i++) begin
      @(negedge clk);
      narrow_event = $urandom_range(0, 3) != 0;
      narrow_count = 2'($urandom_range(0, 3));
      @(negedge clk);
      if (narrow_event) begin
        step_model = (step_model + 8 > NarrowMax) ? NarrowMax : step_model + 8;
        packet_step_model = (packet_step_model + 1 > NarrowMax) ? NarrowMax : packet_step_model + 1;
        odd_model = (odd_model + OddStep > (1 << OddWidth) - 1) ? (1 << OddWidth) - 1
                                                            : odd_model + OddStep;
      end
      counted_model = (counted_model + narrow_count > NarrowMax) ? NarrowMax
                                                                : counted_model + narrow_count;
      odd_counted_model = (odd_counted_model + OddStep * narrow_count > (1 << OddWidth) - 1)
                      ? (1 << OddWidth) - 1 : odd_counted_model + OddStep * narrow_count;
      narrow_event = 1'b0;
      narrow_count = 2'd0;
      expect_eq($sformatf("step 8 counter at event %0d", i), narrow_frames, step_model);
      expect_eq($sformatf("step 1 counter at event %0d", i), narrow_packets, packet_step_model);
      expect_eq($sformatf("step 3 counter at event %0d", i), odd_count, odd_model);
      expect_eq($sformatf("counter of 0 to 3 events at %0d", i), narrow_counted, counted_model);
      expect_eq($sformatf("step 3 counter of 0 to 3 events at %0d", i), odd_counted,
                odd_counted_model);
    end
    expect_eq("step 8 counter saturated", narrow_frames, NarrowMax);
    expect_eq("step 1 counter saturated", narrow_packets, NarrowMax);
    expect_eq("step 3 counter saturated", odd_count, (1 << OddWidth) - 1);
    expect_eq("counter of 0 to 3 events saturated", narrow_counted, NarrowMax);
    expect_eq("step 3 counter of 0 to 3 events saturated", odd_counted, (1 << OddWidth) - 1);

    // Two events one short of the top saturate, and one event still adds.
    reset_dut();
    repeat ((NarrowMax - 1) / 3) begin
      @(negedge clk);
      narrow_count = 2'd3;
    end
    @(negedge clk);
    narrow_count = 2'd0;
    @(negedge clk);
    expect_eq("counter at 252", narrow_counted, NarrowMax - 3);
    narrow_count = 2'd2;
    @(negedge clk);
    narrow_count = 2'd0;
    expect_eq("two events to 254", narrow_counted, NarrowMax - 1);
    narrow_count = 2'd2;
    @(negedge clk);
    narrow_count = 2'd0;
    expect_eq("two events saturate from 254", narrow_counted, NarrowMax);
    reset_dut();
    expect_eq("narrow counters after reset", {
              narrow_frames, narrow_packets, odd_count, narrow_counted, odd_counted}, 0);

    finish();
  end
