// Unsigned digit-serial multiplier with a registered partial product.
module eu_mul_serial #(
    parameter int unsigned AWidth     = 40,
    parameter int unsigned BWidth     = 40,
    parameter int unsigned DigitWidth = 8
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [       AWidth-1:0] a_i,
    input  logic [       BWidth-1:0] b_i,
    output logic                     busy_o,
    output logic                     done_o,
    output logic [AWidth+BWidth-1:0] prod_o
);

  localparam int unsigned Steps = (BWidth + DigitWidth - 1) / DigitWidth;
  localparam int unsigned BPadWidth = Steps * DigitWidth;
  localparam int unsigned PartWidth = AWidth + DigitWidth;
  localparam int unsigned StepWidth = $clog2(Steps + 1);
  localparam int unsigned LowWidth = BPadWidth - DigitWidth;
  localparam int unsigned ProdWidth = PartWidth + LowWidth;

  logic [   AWidth-1:0] multiplicand;
  logic [BPadWidth-1:0] multiplier;
  logic [StepWidth-1:0] digits_left;  // digits still to multiply
  logic                 part_valid;
  logic [PartWidth-1:0] part;  // A times one digit
  logic [StepWidth-1:0] parts_left;  // partial products still to add
  logic [PartWidth-1:0] acc_high;
  logic [ LowWidth-1:0] acc_low;  // digits already final

  // DIGIT PRODUCTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiplicand <= '0;
      multiplier   <= '0;
      digits_left  <= '0;
      part_valid   <= 1'b0;
      part         <= '0;
    end else begin
      part_valid <= 1'b0;
      if (start_i) begin
        multiplicand <= a_i;
        multiplier   <= BPadWidth'(b_i);
        digits_left  <= StepWidth'(Steps);
      end else if (digits_left != '0) begin
        part        <= PartWidth'(multiplicand) * PartWidth'(multiplier[DigitWidth-1:0]);
        part_valid  <= 1'b1;
        multiplier  <= multiplier >> DigitWidth;
        digits_left <= digits_left - 1'b1;
      end
    end
  end

  // SHIFTING ACCUMULATOR
  // The sum moves right by one digit per step, so the adder stays PartWidth wide.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_high   <= '0;
      acc_low    <= '0;
      parts_left <= '0;
      done_o     <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        acc_high   <= '0;
        acc_low    <= '0;
        parts_left <= StepWidth'(Steps);
      end else if (part_valid) begin
        acc_high   <= PartWidth'(acc_high >> DigitWidth) + part;
        acc_low    <= {acc_high[DigitWidth-1:0], acc_low[LowWidth-1:DigitWidth]};
        parts_left <= parts_left - 1'b1;
        done_o     <= (parts_left == StepWidth'(1));
      end
    end
  end

  logic [ProdWidth-1:0] product;
  assign product = {acc_high, acc_low};
  assign prod_o  = product[AWidth+BWidth-1:0];
  assign busy_o  = (digits_left != '0) || (parts_left != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
`endif

endmodule
