// Unsigned multiplier in two registered stages, partial products then sum.
module eu_umul #(
    parameter int unsigned AWidth     = 24,
    parameter int unsigned BWidth     = 24,
    parameter int unsigned ChunkWidth = 12
) (
    input  logic                     clk_i,
    input  logic [       AWidth-1:0] a_i,
    input  logic [       BWidth-1:0] b_i,
    output logic [AWidth+BWidth-1:0] product_o
);

  localparam int unsigned Chunks = (BWidth + ChunkWidth - 1) / ChunkWidth;
  localparam int unsigned PadWidth = Chunks * ChunkWidth;
  localparam int unsigned PartWidth = AWidth + ChunkWidth;

  logic [PadWidth-1:0] b_pad;
  logic [PartWidth-1:0] part_q[Chunks];
  logic [AWidth+BWidth-1:0] product_sum;

  assign b_pad = PadWidth'(b_i);

  // PARTIAL PRODUCTS
  for (genvar chunk = 0; chunk < Chunks; chunk++) begin : g_part
    always_ff @(posedge clk_i) begin
      part_q[chunk] <= PartWidth'(a_i) * PartWidth'(b_pad[chunk*ChunkWidth+:ChunkWidth]);
    end
  end

  // SUM
  always_comb begin
    logic [AWidth+PadWidth-1:0] total;
    total = '0;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      total = total + ((AWidth + PadWidth)'(part_q[chunk]) << (chunk * ChunkWidth));
    end
    product_sum = total[AWidth+BWidth-1:0];
  end

  always_ff @(posedge clk_i) begin
    product_o <= product_sum;
  end

endmodule
