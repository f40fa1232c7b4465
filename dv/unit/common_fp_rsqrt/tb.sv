// Reciprocal square root driven from vectors.txt, results to results.txt.
module tb;

  import eu_pkg::*;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  logic      valid = 1'b0;
  eu_float_t a = '0;
  logic      out_valid;
  eu_float_t result;
  int        tag = 0;
  int        tag_out;
  int        seed = 1;
  int        sent = 0;
  int        received = 0;
  int        errors = 0;
  int        vectors;
  int        results;
  bit        done = 1'b0;

  always #5 clk = !clk;

  eu_fp_rsqrt #(
      .tag_t(int)
  ) dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid),
      .x_i     (a),
      .tag_i   (tag),
      .valid_o (out_valid),
      .result_o(result),
      .tag_o   (tag_out)
  );

  eu_tb_watchdog #(.DefaultLimit(200_000)) u_watchdog (.clk_i(clk));

  always @(negedge clk) begin
    if (rst_n && !done && $urandom_range(4) != 0) begin
      if ($fscanf(vectors, "%h\n", a) == 1) begin
        valid <= 1'b1;
        tag   <= sent;
        sent++;
      end else begin
        valid <= 1'b0;
        done  <= 1'b1;
      end
    end else begin
      valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      $fdisplay(results, "%08h", result);
      if (tag_out != received) begin
        $error("tag %0d arrived as result %0d", tag_out, received);
        errors++;
      end
      received++;
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    vectors = $fopen("vectors.txt", "r");
    results = $fopen("results.txt", "w");
    if (vectors == 0 || results == 0) $fatal(1, "cannot open the vector files");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (done);
    repeat (dut.Latency + 2) @(posedge clk);
    $fclose(results);
    $display("%0d inputs sent, %0d received", sent, received);
    if (errors == 0 && sent == received && sent > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
