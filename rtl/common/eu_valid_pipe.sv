// Valid and tag delay line beside a fixed-latency arithmetic pipeline.
module eu_valid_pipe #(
    parameter int unsigned Latency = 2,
    parameter type         tag_t   = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  tag_t tag_i,
    output logic valid_o,
    output tag_t tag_o
);

  logic [Latency-1:0] valid_q;
  tag_t               tag_q   [Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_i;
    for (int i = 1; i < Latency; i++) begin
      tag_q[i] <= tag_q[i-1];
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign tag_o   = tag_q[Latency-1];

  // ASSERTIONS
  initial
    assert (Latency >= 2)
    else $fatal(1, "%m: a latency under two cycles has no delay line");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##Latency valid_o)
  else $error("%m: result lost in the pipeline");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $past(valid_i, Latency))
  else $error("%m: result without an operand");

endmodule
