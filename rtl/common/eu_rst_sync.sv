// Reset synchronizer, asynchronous assertion and synchronous release.
module eu_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  logic [1:0] chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[0], 1'b1};
    end
  end

  assign rst_no = chain_q[1];

endmodule
