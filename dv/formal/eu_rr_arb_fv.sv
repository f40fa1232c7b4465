// Proof harness of eu_rr_arb with free requests.
module eu_rr_arb_fv #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  logic         rst_ni = 1'b0;
  logic [N-1:0] gnt;

  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  eu_rr_arb #(
      .N(N)
  ) dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .gnt_o    (gnt),
      .advance_i(advance_i)
  );

  eu_rr_arb_props #(
      .N(N)
  ) u_props (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .gnt_o    (gnt),
      .advance_i(advance_i)
  );

endmodule
