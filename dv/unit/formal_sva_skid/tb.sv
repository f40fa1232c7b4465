// The eu_skid proof properties in simulation, with a random source and sink.
module tb;

  localparam int unsigned Width = 8;
  localparam int unsigned NumTracked = 4;

  typedef logic [Width-1:0] word_t;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   valid_in;
  logic                   ready;
  word_t                  data_in;
  logic                   valid_out;
  logic                   ready_out;
  word_t                  data_out;
  logic  [NumTracked-1:0] tracked_free;
  word_t                  tracked         [NumTracked];
  int                     seed = 1;
  int                     passes = 0;
  int                     source_pct = 60;
  int                     sink_pct = 60;
  logic                   taken = 1'b1;

  always #5 clk = !clk;

  eu_tb_watchdog #(.DefaultLimit(150_000)) u_watchdog (.clk_i(clk));

  eu_skid #(
      .data_t(word_t)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .ready_o(ready),
      .data_i (data_in),
      .valid_o(valid_out),
      .ready_i(ready_out),
      .data_o (data_out)
  );

  for (genvar t = 0; t < NumTracked; t++) begin : g_props
    assign tracked[t] = word_t'(8'h21 * (t + 1));

    eu_skid_props #(
        .Width(Width)
    ) u_props (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .valid_i       (valid_in),
        .ready_o       (ready),
        .data_i        (data_in),
        .valid_o       (valid_out),
        .ready_i       (ready_out),
        .data_o        (data_out),
        .tracked_i     (tracked[t]),
        .tracked_free_o(tracked_free[t])
    );
  end

  function automatic bit is_tracked(word_t value);
    for (int t = 0; t < NumTracked; t++) begin
      if (value == tracked[t]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // SOURCE AND SINK
  // An offered word is held until it is taken.
  initial begin
    valid_in  = 1'b0;
    data_in   = '0;
    ready_out = 1'b0;
  end

  always @(negedge clk) begin
    int pick;

    if ($urandom_range(99) == 0) begin
      source_pct = $urandom_range(20, 100);
      sink_pct   = $urandom_range(20, 100);
    end

    if (!valid_in || taken || !rst_n) begin
      valid_in = rst_n && ($urandom_range(99) < source_pct);
      pick = $urandom_range(NumTracked - 1);
      if (tracked_free[pick] && $urandom_range(3) == 0) begin
        data_in = tracked[pick];
      end else begin
        do data_in = word_t'($urandom); while (is_tracked(data_in));
      end
    end
    ready_out = ($urandom_range(99) < sink_pct);
  end

  always @(posedge clk) begin
    taken <= valid_in && ready;
    if (rst_n && valid_out && ready_out && is_tracked(data_out)) passes <= passes + 1;
  end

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

    $display("followed words out: %0d", passes);
    if (passes < 500) begin
      $display("TEST FAILED: too few followed words came out");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
