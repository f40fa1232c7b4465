// Grant and fairness checks of eu_rr_arb.
module eu_rr_arb_props #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic [N-1:0] gnt_o,
    input logic         advance_i
);

  localparam int unsigned WaitWidth = $clog2(N + 1);

  logic                 round;
  logic [WaitWidth-1:0] wait_q[N];  // rounds lost while requesting

  assign round = advance_i && (gnt_o != '0);

  // LOST ROUNDS PER REQUESTER
  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!req_i[i] || (round && gnt_o[i])) begin
        wait_q[i] <= '0;
      end else if (round && wait_q[i] != WaitWidth'(N)) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    // A held request loses at most N - 1 rounds.
`ifdef FORMAL
    served_in_time :
    assert property (@(posedge clk_i) !rst_ni || 32'(wait_q[i]) < N);
`else
    served_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_i[i] && round && !gnt_o[i] |-> 32'(wait_q[i]) < N - 1)
    else $error("eu_rr_arb requester %0d passed over %0d times", i, wait_q[i] + 1);
`endif
  end

  // GRANTS
`ifdef FORMAL
  grant_onehot :
  assert property (@(posedge clk_i) !rst_ni || (gnt_o & (gnt_o - 1'b1)) == '0);
  grant_subset :
  assert property (@(posedge clk_i) !rst_ni || (gnt_o & ~req_i) == '0);
  grant_busy :
  assert property (@(posedge clk_i) !rst_ni || (req_i == '0) || (gnt_o != '0));
`else
  grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("eu_rr_arb grant %b not one-hot", gnt_o);
  grant_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o != '0 |-> (gnt_o & req_i) == gnt_o)
  else $error("eu_rr_arb grant %b outside request %b", gnt_o, req_i);
  grant_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i != '0 |-> gnt_o != '0)
  else $error("eu_rr_arb request %b left without a grant", req_i);
`endif

endmodule
