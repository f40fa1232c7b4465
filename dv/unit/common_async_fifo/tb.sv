// Dual-clock FIFO with unrelated clocks, the read clock the faster, backpressure and a reset of
// each side alone.
module tb;

  localparam int unsigned Width = 16;
  localparam int unsigned Depth = 8;

  logic                wclk = 1'b0;
  logic                rclk = 1'b0;
  logic                wrst_n = 1'b0;
  logic                rrst_n = 1'b0;
  logic                push = 1'b0;
  logic                pop = 1'b0;
  logic                full;
  logic                empty;
  logic                read_side_rst_n;
  logic    [Width-1:0] wdata = '0;
  logic    [Width-1:0] rdata;
  logic    [Width-1:0] model                      [$];
  int                  seed = 1;
  int                  push_pct = 50;
  int                  pop_pct = 50;
  int                  errors = 0;
  int                  popped = 0;
  int                  popped_after_resets = 0;
  int                  resets_done = 0;
  int                  first_push_after_reset = 0;
  realtime             whalf;
  realtime             rhalf;

  eu_async_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .wclk_i (wclk),
      .wrst_ni(wrst_n),
      .push_i (push),
      .data_i (wdata),
      .full_o (full),
      .rclk_i (rclk),
      .rrst_ni(rrst_n),
      .pop_i  (pop),
      .data_o (rdata),
      .empty_o(empty),
      .rrst_no(read_side_rst_n)
  );

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    // A write side must not leave a short reset before the read side has seen it, which holds
    // when three read periods fit in two write periods.
    whalf = 150 + $urandom_range(350);
    rhalf = 40 + $urandom_range(int'(whalf * 2 / 3) - 40);
    $display("write half period %0.0f, read half period %0.0f", whalf, rhalf);
    fork
      forever #(whalf) wclk = !wclk;
      forever #(rhalf) rclk = !rclk;
    join_none
  end

  // WRITE SIDE
  logic write_was_reset = 1'b1;
  always @(negedge wclk) begin
    push <= !full && ($urandom_range(99) < push_pct);
  end

  always @(posedge wclk) begin
    if (push && !full) begin
      model.push_back(wdata);
      wdata <= wdata + 1'b1;
      if (write_was_reset) begin
        write_was_reset = 1'b0;
        first_push_after_reset++;
      end
    end
  end

  // READ SIDE
  always @(negedge rclk) begin
    pop <= !empty && ($urandom_range(99) < pop_pct);
  end

  always @(posedge rclk) begin
    if (pop && !empty) begin
      if (model.size() == 0 || rdata !== model[0]) begin
        $error("popped %h, expected %h", rdata, model.size() ? model[0] : 'x);
        errors++;
      end else begin
        void'(model.pop_front());
      end
      popped++;
      if (resets_done == 2) popped_after_resets++;
    end
  end

  // Either reset flushes the FIFO once it reaches the read side. Until then the read side may
  // still pop what was written before a write reset.
  always @(negedge read_side_rst_n) begin
    model.delete();
    write_was_reset = 1'b1;
  end

  // WATCHDOG
  eu_tb_watchdog #(.DefaultLimit(100_000)) u_watchdog (.clk_i(wclk));

  task automatic traffic(int cycles);
    for (int phase = 0; phase < 3; phase++) begin
      case (phase)
        0: begin
          push_pct = 50;
          pop_pct  = 50;
        end
        1: begin
          push_pct = 95;
          pop_pct  = 25;
        end
        default: begin
          push_pct = 25;
          pop_pct  = 95;
        end
      endcase
      repeat (cycles) @(posedge wclk);
    end
    push_pct = 60;
    pop_pct  = 60;
  endtask

  initial begin
    #2000;
    wrst_n = 1'b1;
    #700;
    rrst_n = 1'b1;
    traffic(3000);

    // Write side reset alone, off any clock edge.
    #30;
    wrst_n = 1'b0;
    #(whalf * 5.3);
    wrst_n = 1'b1;
    resets_done++;
    traffic(3000);

    // Read side reset alone.
    #70;
    rrst_n = 1'b0;
    #(rhalf * 7.1);
    rrst_n = 1'b1;
    resets_done++;
    traffic(3000);

    // Drain.
    push_pct = 0;
    pop_pct  = 100;
    repeat (100) @(posedge rclk);
    $display("popped %0d, %0d after both resets, left %0d, pushes after reset %0d", popped,
             popped_after_resets, model.size(), first_push_after_reset);
    if (errors == 0 && model.size() == 0 && popped_after_resets > 1000 && popped > 4000
        && first_push_after_reset == 3) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
