// Reset synchronizer and bit synchronizer timing.
module tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;  // in reset from the start, as at power-up
  logic rst_sync_n;
  logic rst_unit_n;
  logic d = 1'b0;
  logic q2;
  logic q3;
  logic history[$];
  int seed = 1;
  int errors = 0;
  int checks = 0;

  always #50 clk = !clk;

  eu_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // One stage behind the two, as inside every unit of the block
  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync_unit (
      .clk_i (clk),
      .rst_ni(rst_sync_n),
      .rst_no(rst_unit_n)
  );

  eu_sync #(
      .Stages(2)
  ) u_sync2 (
      .clk_i(clk),
      .rst_ni(rst_sync_n),
      .d_i(d),
      .q_o(q2)
  );
  eu_sync #(
      .Stages(3)
  ) u_sync3 (
      .clk_i(clk),
      .rst_ni(rst_sync_n),
      .d_i(d),
      .q_o(q3)
  );

  eu_tb_watchdog #(.DefaultLimit(15_000)) u_watchdog (.clk_i(clk));

  // The synchronized reset must fall with no clock edge, and rise on exactly
  // the second edge after the release. The one-stage copy rises on the third.
  task automatic reset_pulse();
    #(1 + $urandom_range(70));
    rst_n = 1'b0;
    #1;
    if (rst_sync_n !== 1'b0 || rst_unit_n !== 1'b0) begin
      $error("reset not asserted asynchronously");
      errors++;
    end
    #(30 + $urandom_range(200));
    rst_n = 1'b1;
    @(posedge clk);
    #10;
    if (rst_sync_n !== 1'b0) begin
      $error("reset released after one edge");
      errors++;
    end
    @(posedge clk);
    #10;
    if (rst_sync_n !== 1'b1) begin
      $error("reset not released after two edges");
      errors++;
    end
    if (rst_unit_n !== 1'b0) begin
      $error("one-stage reset released with its input");
      errors++;
    end
    @(posedge clk);
    #10;
    if (rst_unit_n !== 1'b1) begin
      $error("one-stage reset not released one edge after its input");
      errors++;
    end
    checks++;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    for (int k = 0; k < 20; k++) begin
      reset_pulse();
      history.delete();
      for (int n = 0; n < 200; n++) begin
        @(negedge clk);
        d = 1'($urandom_range(1));
        history.push_front(d);
        @(posedge clk);
        #10;
        // q2 shows the value taken two edges ago, q3 three edges ago.
        if (history.size() > 2 && q2 !== history[1]) begin
          $error("two-stage output %b, expected %b", q2, history[1]);
          errors++;
        end
        if (history.size() > 3 && q3 !== history[2]) begin
          $error("three-stage output %b, expected %b", q3, history[2]);
          errors++;
        end
        checks++;
      end
    end
    if (errors == 0 && checks > 4000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
