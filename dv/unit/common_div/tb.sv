// Sequential divider against wide testbench arithmetic.
module div_harness #(
    parameter int unsigned NumWidth = 32,
    parameter int unsigned DenWidth = 32,
    parameter int unsigned QuoWidth = 32,
    parameter int unsigned Count    = 2000
) (
    input logic clk,
    input logic rst_n
);

  logic                start = 1'b0;
  logic [NumWidth-1:0] num = '0;
  logic [DenWidth-1:0] den = '0;
  logic                busy;
  logic                done;
  logic [QuoWidth-1:0] quo;
  logic [DenWidth-1:0] rem;
  logic                div_zero;
  int                  errors = 0;
  int                  checked = 0;
  int                  zeros = 0;
  int                  overflows = 0;
  bit                  finished = 1'b0;

  eu_div #(
      .NumWidth(NumWidth),
      .DenWidth(DenWidth),
      .QuoWidth(QuoWidth)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (start),
      .num_i     (num),
      .den_i     (den),
      .busy_o    (busy),
      .done_o    (done),
      .quo_o     (quo),
      .rem_o     (rem),
      .div_zero_o(div_zero)
  );

  function automatic logic [127:0] random_bits(int unsigned width);
    logic [127:0] value;
    int unsigned keep;
    value = {$urandom, $urandom, $urandom, $urandom};
    // Vary magnitudes so small and full-size operands both occur.
    keep  = $urandom_range(width, 1);
    return value & ((128'd1 << keep) - 1);
  endfunction

  initial begin
    logic [127:0] n;
    logic [127:0] d;
    logic [127:0] q;
    logic [127:0] r;
    int           latency;
    @(posedge rst_n);
    for (int k = 0; k < Count; k++) begin
      case (k % 50)
        0: begin
          n = random_bits(NumWidth);
          d = '0;
        end
        1: begin
          n = (128'd1 << NumWidth) - 1;
          d = 1;
        end
        2: begin
          n = (128'd1 << NumWidth) - 1;
          d = (128'd1 << DenWidth) - 1;
        end
        3: begin
          n = 0;
          d = random_bits(DenWidth) | 1;
        end
        default: begin
          n = random_bits(NumWidth);
          d = random_bits(DenWidth);
        end
      endcase
      @(negedge clk);
      start = 1'b1;
      num   = NumWidth'(n);
      den   = DenWidth'(d);
      @(negedge clk);
      start   = 1'b0;
      latency = 1;
      while (!done) begin
        @(negedge clk);
        latency++;
        if (latency > QuoWidth + 5) $fatal(1, "divider hung");
      end
      if (latency != QuoWidth + 1) begin
        $error("latency %0d, expected %0d", latency, QuoWidth + 1);
        errors++;
      end
      if (d == 0) begin
        zeros++;
        if (!div_zero || quo !== '1) begin
          $error("%0d / 0: quo %h flag %b", n, quo, div_zero);
          errors++;
        end
      end else begin
        q = n / d;
        r = n % d;
        if (q >> QuoWidth != 0) begin
          overflows++;
          if (quo !== '1 || div_zero) begin
            $error("%0d / %0d overflows: quo %h", n, d, quo);
            errors++;
          end
        end else if (quo !== QuoWidth'(q) || rem !== DenWidth'(r) || div_zero) begin
          $error("%0d / %0d: quo %0d rem %0d, expected %0d %0d", n, d, quo, rem, q, r);
          errors++;
        end
      end
      checked++;
      if ($urandom_range(3) == 0) repeat ($urandom_range(3)) @(negedge clk);
    end
    finished = 1'b1;
  end

endmodule

module tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   seed = 1;

  always #5 clk = !clk;

  div_harness #(
      .NumWidth(32),
      .DenWidth(32),
      .QuoWidth(32)
  ) u_square (
      .*
  );
  div_harness #(
      .NumWidth(60),
      .DenWidth(34),
      .QuoWidth(36)
  ) u_ratio (
      .*
  );
  div_harness #(
      .NumWidth(12),
      .DenWidth(20),
      .QuoWidth(24)
  ) u_wide_quo (
      .*
  );

  eu_tb_watchdog #(.DefaultLimit(300_000)) u_watchdog (.clk_i(clk));

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (u_square.finished && u_ratio.finished && u_wide_quo.finished);
    $display("checked %0d %0d %0d, divide by zero %0d, overflow %0d", u_square.checked,
             u_ratio.checked, u_wide_quo.checked, u_square.zeros, u_ratio.overflows);
    if (u_square.errors + u_ratio.errors + u_wide_quo.errors == 0 && u_ratio.overflows > 10
        && u_square.zeros > 10) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
