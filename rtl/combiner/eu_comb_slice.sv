// Flushable valid/ready register slice that drives valid and data from flops.
module eu_comb_slice #(
    parameter type data_t = logic [31:0]
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  flush_i,
    input  logic  valid_i,
    output logic  ready_o,
    input  data_t data_i,
    output logic  valid_o,
    input  logic  ready_i,
    output data_t data_o
);

  logic  out_valid_q;
  logic  spare_valid_q;
  data_t out_data_q;
  data_t spare_data_q;
  logic  in_fire;
  logic  out_fire;

  assign in_fire  = valid_i && ready_o;
  assign out_fire = out_valid_q && ready_i;
  assign ready_o  = !spare_valid_q;
  assign valid_o  = out_valid_q;
  assign data_o   = out_data_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (!out_valid_q || out_fire) begin
      out_valid_q   <= in_fire || spare_valid_q;
      spare_valid_q <= 1'b0;
    end else if (in_fire) begin
      spare_valid_q <= 1'b1;
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (!out_valid_q || out_fire) begin
      out_data_q <= spare_valid_q ? spare_data_q : data_i;
    end
    if (in_fire && out_valid_q && !out_fire) begin
      spare_data_q <= data_i;
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      valid_o && !ready_i && !flush_i
  ) || (valid_o && data_o == $past(
      data_o
  )))
  else $error("%m: stalled output dropped or changed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !spare_valid_q || out_valid_q)
  else $error("%m: spare entry without an output entry");

endmodule
