// Round-robin arbiter against a reference pointer model.
module tb;

  localparam int unsigned N = 5;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic [N-1:0] req = '0;
  logic [N-1:0] gnt;
  logic         advance = 1'b0;
  int           last_winner;
  int           seed = 1;
  int           errors = 0;
  int           wins           [N];

  always #5 clk = !clk;

  eu_tb_watchdog #(.DefaultLimit(80_000)) u_watchdog (.clk_i(clk));

  eu_rr_arb #(
      .N(N)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .gnt_o    (gnt),
      .advance_i(advance)
  );

  // The winner is the first requester after the last advanced winner.
  function automatic logic [N-1:0] expected_grant(logic [N-1:0] request, int last);
    for (int k = 1; k <= N; k++) begin
      int index;
      index = (last + k) % N;
      if (request[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  always @(negedge clk) begin
    for (int i = 0; i < N; i++) begin
      req[i] <= ($urandom_range(99) < 40 + 10 * i);
    end
    advance <= ($urandom_range(99) < 70);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_winner = N - 1;
    end else begin
      if (gnt !== expected_grant(req, last_winner)) begin
        $error("req %b: grant %b, expected %b", req, gnt, expected_grant(req, last_winner));
        errors++;
      end
      if (advance && gnt != '0) begin
        last_winner = $clog2(gnt);
        wins[last_winner]++;
      end
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10000) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (10000) @(posedge clk);
    for (int i = 0; i < N; i++) $display("requester %0d won %0d", i, wins[i]);
    if (errors == 0 && wins[0] > 1000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
