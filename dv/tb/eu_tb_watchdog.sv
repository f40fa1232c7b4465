// Cycle watchdog that ends a stuck simulation.
module eu_tb_watchdog #(
    parameter longint unsigned DefaultLimit = 1_000_000  // cycles, +watchdog_cycles=N overrides
) (
    input logic clk_i
);
  longint unsigned limit = DefaultLimit;
  longint unsigned cycles = 0;

  initial void'($value$plusargs("watchdog_cycles=%d", limit));

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles >= limit) $fatal(1, "watchdog: %0d of %0d cycles, no end", cycles, limit);
  end

  // A final block does not run after $fatal, so the line above carries the count then.
  final $display("watchdog: %0d of %0d cycles", cycles, limit);

  // Tests that know their length set the limit, unless the plusarg is given. Testing for the
  // plusarg here keeps the result the same whichever time-zero process runs first.
  function automatic void set_limit(input longint unsigned new_limit);
    if (!$test$plusargs("watchdog_cycles=")) limit = new_limit;
  endfunction

endmodule
