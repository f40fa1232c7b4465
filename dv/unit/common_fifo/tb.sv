// Random push, pop and flush against a queue model, in flops and in RAM.
module fifo_harness #(
    parameter int unsigned Width  = 8,
    parameter int unsigned Depth  = 5,
    parameter bit          UseRam = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input int   push_pct,
    input int   pop_pct
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  flush;
  logic                  push;
  logic                  pop;
  logic                  full;
  logic                  empty;
  logic [     Width-1:0] wdata;
  logic [     Width-1:0] rdata;
  logic [CountWidth-1:0] count;
  logic [     Width-1:0] model  [$];
  int                    errors;
  int                    pops;

  eu_fifo #(
      .Width (Width),
      .Depth (Depth),
      .UseRam(UseRam)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .flush_i(flush),
      .push_i (push),
      .data_i (wdata),
      .full_o (full),
      .pop_i  (pop),
      .data_o (rdata),
      .empty_o(empty),
      .count_o(count)
  );

  initial begin
    errors = 0;
    pops   = 0;
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word = Width'({word, $urandom});
    end
    return word;
  endfunction

  // STIMULUS
  always @(negedge clk) begin
    flush <= run && ($urandom_range(999) == 0);
    push  <= run && !full && ($urandom_range(99) < push_pct);
    pop   <= run && !empty && ($urandom_range(99) < pop_pct);
    wdata <= random_word();
  end

  // CHECK
  always @(posedge clk) begin
    if (rst_n) begin
      if (32'(count) != model.size()) begin
        $error("depth %0d: count %0d, model %0d", Depth, count, model.size());
        errors++;
      end
      if (empty != (model.size() == 0) || full != (model.size() == Depth)) begin
        $error("depth %0d: flags empty %0b full %0b, model %0d", Depth, empty, full, model.size());
        errors++;
      end
      if (flush) begin
        model.delete();
      end else begin
        if (pop) begin
          if (rdata !== model[0]) begin
            $error("depth %0d: popped %h, expected %h", Depth, rdata, model[0]);
            errors++;
          end
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          model.push_back(wdata);
        end
      end
    end else begin
      model.delete();
    end
  end

endmodule

module tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  int   push_pct = 50;
  int   pop_pct = 50;
  int   seed = 1;

  always #5 clk = !clk;

  fifo_harness #(
      .Width (8),
      .Depth (5),
      .UseRam(1'b0)
  ) u_small (
      .*
  );
  fifo_harness #(
      .Width (128),
      .Depth (64),
      .UseRam(1'b1)
  ) u_ram (
      .*
  );
  fifo_harness #(
      .Width (20),
      .Depth (3),
      .UseRam(1'b1)
  ) u_ram_short (
      .*
  );
  fifo_harness #(
      .Width (64),
      .Depth (100),
      .UseRam(1'b1)
  ) u_ram_odd (
      .*
  );

  // WATCHDOG
  eu_tb_watchdog #(.DefaultLimit(120_000)) u_watchdog (.clk_i(clk));

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run   <= 1'b1;

    // Phases: balanced, filling, draining, full rate, then reset in traffic.
    for (int phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        0: begin
          push_pct = 50;
          pop_pct  = 50;
        end
        1: begin
          push_pct = 90;
          pop_pct  = 20;
        end
        2: begin
          push_pct = 20;
          pop_pct  = 90;
        end
        default: begin
          push_pct = 100;
          pop_pct  = 100;
        end
      endcase
      repeat (4000) @(posedge clk);
      if (phase == 4) begin
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    run <= 1'b0;
    repeat (5) @(posedge clk);

    $display("pops: %0d %0d %0d %0d", u_small.pops, u_ram.pops, u_ram_short.pops, u_ram_odd.pops);
    if (u_small.errors + u_ram.errors + u_ram_short.errors + u_ram_odd.errors == 0
        && u_small.pops > 5000 && u_ram.pops > 5000 && u_ram_short.pops > 5000
        && u_ram_odd.pops > 5000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
