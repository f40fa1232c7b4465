// Register smoke test through the top level.
module tb;
  eu_tb_env #(.WatchdogCycles(3_500)) env ();

  int unsigned seed;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    env.start_up(20 + seed % 7);
    env.run_config("config.txt");
    repeat (50) @(posedge env.clk);

    if (env.error_count() != 0 || env.proto.open_transactions() != 0) begin
      $display("errors %0d, open AXI transactions %0d", env.error_count(),
               env.proto.open_transactions());
      $display("TEST FAILED");
    end else begin
      $display("%0d APB accesses", env.host.accesses);
      $display("TEST PASSED");
    end
    $finish;
  end
endmodule
