// Round-robin arbiter with a combinational one-hot grant.
module eu_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    output logic [N-1:0] gnt_o,
    input  logic         advance_i
);

  // Requester i has priority when it sits at or above the pointer, so the
  // last winner drops to the lowest priority once the grant is advanced.
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;
  logic [N-1:0] next_mask;

  assign masked_req = req_i & mask_q;

  always_comb begin
    masked_gnt = '0;
    plain_gnt  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        masked_gnt = '0;
        masked_gnt[i] = 1'b1;
      end
      if (req_i[i]) begin
        plain_gnt = '0;
        plain_gnt[i] = 1'b1;
      end
    end
  end

  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;

  // POINTER
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < N; i++) begin
      next_mask[i] = seen;
      seen = seen | gnt_o[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && gnt_o != '0) begin
      mask_q <= next_mask;
    end
  end

  // ASSERTIONS
  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & (gnt_o - 1'b1)) == '0)
  else $error("eu_rr_arb grant is not one-hot");
  grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) == (gnt_o != '0))
  else $error("eu_rr_arb grant without request or request without grant");
  grant_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("eu_rr_arb granted an idle requester");

endmodule
