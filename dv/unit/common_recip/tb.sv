// Reciprocal relative error on small, edge and random inputs.
module recip_harness #(
    parameter int unsigned Width     = 32,
    parameter int unsigned MantWidth = 20,
    parameter real         Bound     = 2.0 ** -17,  // largest relative error
    parameter int unsigned Count     = 150000
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned ShiftWidth = $clog2(MantWidth + Width);

  logic                  valid = 1'b0;
  logic [     Width-1:0] x = '0;
  logic [     Width-1:0] x_out;
  logic                  out_valid;
  logic [ MantWidth-1:0] mant;
  logic [ShiftWidth-1:0] shift;
  real                   worst = 0.0;
  int                    errors = 0;
  int                    sent = 0;
  int                    checked = 0;

  eu_recip #(
      .Width    (Width),
      .MantWidth(MantWidth),
      .tag_t    (logic [Width-1:0])
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .x_i    (x),
      .tag_i  (x),
      .valid_o(out_valid),
      .mant_o (mant),
      .shift_o(shift),
      .tag_o  (x_out)
  );

  function automatic logic [Width-1:0] next_input(int index);
    logic [Width-1:0] value;
    if (index < 1 << 16) return Width'(index);  // every small value, and zero
    case (index % 4)
      0: return Width'(1) << $urandom_range(Width - 1);
      1: begin
        value = Width'(1) << $urandom_range(Width - 1);
        return value + Width'($urandom_range(2)) - 1'b1;
      end
      default: begin
        value = {$urandom, $urandom};
        return value >> $urandom_range(Width - 1);
      end
    endcase
  endfunction

  always @(negedge clk) begin
    if (rst_n && sent < Count && $urandom_range(7) != 0) begin
      valid <= 1'b1;
      x     <= next_input(sent);
      sent++;
    end else begin
      valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      real error;
      if (x_out == '0) begin
        if (mant !== '1 || shift !== '0) begin
          $error("1/0 gave %h, %0d", mant, shift);
          errors++;
        end
      end else begin
        error = real'(mant) * 2.0 ** (-1.0 * real'(shift)) * real'(x_out) - 1.0;
        if (error < 0) error = -error;
        if (error > worst) worst = error;
        if (error > Bound || !mant[MantWidth-1]) begin
          $error("1/%0d gave %h * 2^-%0d, relative error %e", x_out, mant, shift, error);
          errors++;
        end
      end
      checked++;
    end
  end

endmodule

module tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   seed = 1;

  always #5 clk = !clk;

  recip_harness #(.Width(32)) u_default (.*);
  recip_harness #(
      .Width(16),
      .MantWidth(18),
      .Count(70000)
  ) u_short (
      .*
  );

  eu_tb_watchdog #(.DefaultLimit(700_000)) u_watchdog (.clk_i(clk));

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (u_default.sent == u_default.Count && u_short.sent == u_short.Count);
    repeat (20) @(posedge clk);
    $display("W32 M20: %0d checked, worst relative error %e (2^%0.2f)", u_default.checked,
             u_default.worst, $ln(u_default.worst) / $ln(2.0));
    $display("W16 M18: %0d checked, worst relative error %e (2^%0.2f)", u_short.checked,
             u_short.worst, $ln(u_short.worst) / $ln(2.0));
    if (u_default.errors + u_short.errors == 0 && u_default.checked == u_default.Count
        && u_short.checked == u_short.Count) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
