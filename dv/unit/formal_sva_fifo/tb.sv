// The eu_fifo proof properties in simulation, on a flop FIFO and a RAM FIFO.
module fifo_lane #(
    parameter int unsigned Depth  = 5,
    parameter bit          UseRam = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   passes_o  // followed words that came out
);

  localparam int unsigned Width = 8;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned NumTracked = 4;

  logic                  flush;
  logic                  push;
  logic [     Width-1:0] data_in;
  logic                  full;
  logic                  pop;
  logic [     Width-1:0] data_out;
  logic                  empty;
  logic [CountWidth-1:0] count;
  logic [NumTracked-1:0] tracked_free;
  logic [     Width-1:0] tracked      [NumTracked];

  eu_fifo #(
      .Width (Width),
      .Depth (Depth),
      .UseRam(UseRam)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .push_i (push),
      .data_i (data_in),
      .full_o (full),
      .pop_i  (pop),
      .data_o (data_out),
      .empty_o(empty),
      .count_o(count)
  );

  for (genvar t = 0; t < NumTracked; t++) begin : g_props
    assign tracked[t] = Width'(8'h11 * (t + 1));

    eu_fifo_props #(
        .Width(Width),
        .Depth(Depth)
    ) u_props (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .flush_i       (flush),
        .push_i        (push),
        .data_i        (data_in),
        .full_o        (full),
        .pop_i         (pop),
        .data_o        (data_out),
        .empty_o       (empty),
        .count_o       (count),
        .tracked_i     (tracked[t]),
        .tracked_free_o(tracked_free[t])
    );
  end

  function automatic bit is_tracked(logic [Width-1:0] value);
    for (int t = 0; t < NumTracked; t++) begin
      if (value == tracked[t]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // STIMULUS
  int push_pct;
  int pop_pct;

  initial begin
    flush    = 1'b0;
    push     = 1'b0;
    pop      = 1'b0;
    data_in  = '0;
    passes_o = 0;
    push_pct = 50;
    pop_pct  = 50;
  end

  always @(negedge clk_i) begin
    logic [Width-1:0] value;
    int pick;

    if ($urandom_range(199) == 0) begin
      push_pct = $urandom_range(10, 95);
      pop_pct  = $urandom_range(10, 95);
    end

    pick = $urandom_range(NumTracked - 1);
    if (tracked_free[pick] && $urandom_range(3) == 0) begin
      value = tracked[pick];
    end else begin
      do value = Width'($urandom); while (is_tracked(value));
    end

    push    = !full && ($urandom_range(99) < push_pct);
    pop     = !empty && ($urandom_range(99) < pop_pct);
    data_in = value;
    flush   = ($urandom_range(499) == 0);
  end

  always @(posedge clk_i) begin
    if (rst_ni && pop && !empty && !flush && is_tracked(data_out)) passes_o <= passes_o + 1;
  end

endmodule

module tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   seed = 1;
  int   flop_passes;
  int   ram_passes;

  always #5 clk = !clk;

  eu_tb_watchdog #(.DefaultLimit(150_000)) u_watchdog (.clk_i(clk));

  fifo_lane #(
      .Depth (5),
      .UseRam(1'b0)
  ) u_flops (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .passes_o(flop_passes)
  );

  fifo_lane #(
      .Depth (4),
      .UseRam(1'b1)
  ) u_ram (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .passes_o(ram_passes)
  );

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20_000) @(posedge clk);

    // Reset under traffic
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (20_000) @(posedge clk);

    $display("followed words out: flops %0d, RAM %0d", flop_passes, ram_passes);
    if (flop_passes < 100 || ram_passes < 100) begin
      $display("TEST FAILED: too few followed words came out");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
