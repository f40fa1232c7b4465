// Reset synchronizer, asynchronous assertion and synchronous release.
module eu_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // Simulation starts the chain high, so the first fall of rst_ni is an edge on rst_no for the
  // flops behind it. A two-state simulator misses that edge when rst_no starts low, and those
  // flops then keep their random start values until the first clock edge.
`ifdef SYNTHESIS
  logic [Stages-1:0] chain_q;
`else
  logic [Stages-1:0] chain_q = '1;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= Stages'({chain_q, 1'b1});
    end
  end

  // The flops clear at once on a reset, so in silicon the output is the last
  // flop alone and the reset pins of the chain are the only ends of a path
  // from the raw reset. Simulation also gates it with the raw reset, so it is
  // low from the first instant of a reset while the flops still hold random
  // start-up values.
`ifdef SYNTHESIS
  assign rst_no = chain_q[Stages-1];
`else
  assign rst_no = chain_q[Stages-1] && rst_ni;
`endif

  // ASSERTIONS
  // A single stage is only used behind another synchronizer, whose output is
  // already released on a clock edge.
  initial begin
    assert (Stages >= 1)
    else $error("eu_rst_sync needs at least one stage");
  end
  assert property (@(posedge clk_i) rst_ni || !rst_no)
  else $error("%m: reset released while the raw reset is asserted");
  // A release on a clock edge is a race in simulation, so only the edge
  // before the rise is required to see the raw reset high. The previous
  // values are held in flops of their own, which synthesis drops, so the
  // check stays a single expression that the proofs can read.
  logic raw_q;
  logic out_q;

  always_ff @(posedge clk_i) begin
    raw_q <= rst_ni;
    out_q <= rst_no;
  end

  assert property (@(posedge clk_i) !rst_no || out_q || raw_q)
  else $error("%m: reset released without a clean clock edge");

endmodule
