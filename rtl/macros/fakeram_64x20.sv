// Simulation model of the fakeram_64x20 one-port macro.
module fakeram_64x20 (
    output logic [19:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [19:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [19:0] mem[64];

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
