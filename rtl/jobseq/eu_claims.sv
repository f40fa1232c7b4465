// Oldest ring claim, pipelined, as the ring writer's protection pointer.
module eu_claims
  import eu_pkg::*;
#(
    parameter int unsigned NumClaims = 6
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       added_i,          // a claim is written at this edge
    input  logic       [NumClaims-1:0] valid_i,
    input  frame_idx_t [NumClaims-1:0] start_i,
    output logic                       protect_valid_o,
    output frame_idx_t                 protect_ptr_o
);

  localparam int unsigned NumPairs = (NumClaims + 1) / 2;

  // PAIR MINIMA
  logic       [NumPairs-1:0] pair_valid;
  frame_idx_t [NumPairs-1:0] pair_min;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid <= '0;
      pair_min   <= '0;
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        if (2 * p + 1 >= NumClaims || !valid_i[2*p+1]) begin
          pair_valid[p] <= valid_i[2*p];
          pair_min[p]   <= start_i[2*p];
        end else if (!valid_i[2*p] || start_i[2*p+1] < start_i[2*p]) begin
          pair_valid[p] <= 1'b1;
          pair_min[p]   <= start_i[2*p+1];
        end else begin
          pair_valid[p] <= 1'b1;
          pair_min[p]   <= start_i[2*p];
        end
      end
    end
  end

  // OVERALL MINIMUM
  logic       tree_valid;
  frame_idx_t tree_min;
  logic       lowest_valid;
  frame_idx_t lowest;

  always_comb begin
    lowest_valid = 1'b0;
    lowest       = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (pair_valid[p] && (!lowest_valid || pair_min[p] < lowest)) begin
        lowest = pair_min[p];
      end
      lowest_valid = lowest_valid | pair_valid[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid <= 1'b0;
      tree_min   <= '0;
    end else begin
      tree_valid <= lowest_valid;
      tree_min   <= lowest;
    end
  end

  // OUTPUT
  // From the edge that adds a claim until the minimum includes it, the pointer
  // is held, so it never moves past the new claim and then back.
  logic [1:0] added_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      added_q         <= '0;
      protect_valid_o <= 1'b0;
      protect_ptr_o   <= '0;
    end else begin
      added_q <= {added_q[0], added_i};
      if (!(added_i || added_q != '0) || !protect_valid_o) begin
        protect_valid_o <= tree_valid;
        protect_ptr_o   <= tree_min;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  never_backwards :
  assert property (@(posedge clk_i) disable iff (!rst_ni) protect_valid_o && $past(
      protect_valid_o
  ) |-> protect_ptr_o >= $past(
      protect_ptr_o
  ));
`endif

endmodule
