// Simulation model of the fakeram7_64x25 one-port macro.
module fakeram7_64x25 (
    output logic [24:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [24:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [24:0] mem[64];

  // A write cycle also reads, and returns the old word.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end
  end

endmodule
