// Register slice for the host table-write bus at a unit's input.
module eu_tbl_wr_reg
  import eu_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  eu_tbl_wr_t tbl_wr_i,
    output eu_tbl_wr_t tbl_wr_o
);

  // Only the valid bit is reset, so the wide payload needs no reset net.
  logic       valid_q;
  eu_tbl_wr_t data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= tbl_wr_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_wr_i.valid) begin
      data_q <= tbl_wr_i;
    end
  end

  always_comb begin
    tbl_wr_o       = data_q;
    tbl_wr_o.valid = valid_q;
  end

endmodule
