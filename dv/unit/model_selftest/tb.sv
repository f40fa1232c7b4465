// Carrier for the reference model self-test, which check.py runs after this simulation.
module tb;
  logic clk;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  eu_tb_watchdog #(.DefaultLimit(35)) watchdog (.clk_i(clk));

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    repeat (10) @(posedge clk);
    $display("model self-test runs in check.py, seed %0d", seed);
    $display("TEST PASSED");
    $finish;
  end
endmodule
