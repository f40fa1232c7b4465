// Skid buffer under random valid and ready, checked against a queue.
module tb;

  typedef logic [15:0] word_t;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  logic  in_valid = 1'b0;
  logic  in_ready;
  word_t in_data = '0;
  logic  out_valid;
  logic  out_ready = 1'b0;
  word_t out_data;
  word_t model[$];
  word_t next_word = '0;
  int    seed = 1;
  int    in_pct = 50;
  int    out_pct = 50;
  int    errors = 0;
  int    received = 0;
  int    full_rate_beats = 0;
  logic  taken = 1'b0;

  always #5 clk = !clk;

  eu_tb_watchdog #(.DefaultLimit(70_000)) u_watchdog (.clk_i(clk));

  eu_skid #(
      .data_t(word_t)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(in_valid),
      .ready_o(in_ready),
      .data_i (in_data),
      .valid_o(out_valid),
      .ready_i(out_ready),
      .data_o (out_data)
  );

  // STIMULUS
  // The source keeps valid and data until they are taken.
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (!in_valid || taken) begin
      in_valid <= ($urandom_range(99) < in_pct);
      in_data  <= next_word;
    end
    out_ready <= ($urandom_range(99) < out_pct);
  end

  // CHECK
  always @(posedge clk) begin
    taken <= in_valid && in_ready;
    if (!rst_n) begin
      model.delete();
    end else begin
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        next_word <= next_word + 1'b1;
      end
      if (out_valid && out_ready) begin
        if (model.size() == 0 || out_data !== model[0]) begin
          $error("got %h, expected %h", out_data, model.size() ? model[0] : 'x);
          errors++;
        end else begin
          void'(model.pop_front());
        end
        received++;
        if (in_pct == 100 && out_pct == 100) full_rate_beats++;
      end
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      case (phase % 3)
        0: begin
          in_pct  = 50;
          out_pct = 50;
        end
        1: begin
          in_pct  = 90;
          out_pct = 30;
        end
        default: begin
          in_pct  = 100;
          out_pct = 100;
        end
      endcase
      repeat (3000) @(posedge clk);
      if (phase == 3) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    // Drain
    in_pct  = 0;
    out_pct = 100;
    repeat (10) @(posedge clk);
    $display("received %0d, at full rate %0d of 6000 cycles", received, full_rate_beats);
    if (errors == 0 && model.size() == 0 && received > 8000 && full_rate_beats > 5900) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
