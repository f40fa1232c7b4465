// The eu_rr_arb proof properties in simulation, with held and random requests.
module tb;

  localparam int unsigned N = 5;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic [N-1:0] req;
  logic [N-1:0] gnt;
  logic         advance;
  logic [N-1:0] hold;
  int           seed = 1;
  int           rounds = 0;
  int           longest = 0;

  always #5 clk = !clk;

  eu_tb_watchdog #(.DefaultLimit(150_000)) u_watchdog (.clk_i(clk));

  eu_rr_arb #(
      .N(N)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .gnt_o    (gnt),
      .advance_i(advance)
  );

  eu_rr_arb_props #(
      .N(N)
  ) u_props (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .gnt_o    (gnt),
      .advance_i(advance)
  );

  // STIMULUS
  // A requester in hold keeps its request until it wins a round.
  initial begin
    req     = '0;
    advance = 1'b0;
    hold    = '0;
  end

  always @(negedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (hold[i]) begin
        req[i] = 1'b1;
      end else begin
        req[i]  = ($urandom_range(99) < 30 + 12 * i);
        hold[i] = req[i] && ($urandom_range(3) == 0);
      end
    end
    advance = ($urandom_range(99) < 75);
  end

  always @(posedge clk) begin
    if (rst_n && advance && gnt != '0) begin
      rounds <= rounds + 1;
      hold   <= hold & ~gnt;
    end
    for (int i = 0; i < N; i++) begin
      if (32'(u_props.wait_q[i]) > longest) longest = 32'(u_props.wait_q[i]);
    end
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

    $display("rounds %0d, longest wait %0d rounds", rounds, longest);
    if (rounds < 10_000 || longest != N - 1) begin
      $display("TEST FAILED: the arbiter was not loaded to its worst case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
