// Cycle watchdog that ends a stuck simulation.
module eu_tb_watchdog #(
    parameter longint unsigned DefaultLimit = 1_000_000  // cycles, +watchdog_cycles=N overrides
) (
    input logic clk_i
);
  longint unsigned limit;
  longint unsigned cycles;

  initial begin
    limit  = DefaultLimit;
    cycles = 0;
    void'($value$plusargs("watchdog_cycles=%d", limit));
  end

  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles >= limit) $fatal(1, "watchdog: no end after %0d cycles", limit);
  end

  // Tests that know their length tighten the limit.
  function automatic void set_limit(input longint unsigned new_limit);
    limit = new_limit;
  endfunction

endmodule
