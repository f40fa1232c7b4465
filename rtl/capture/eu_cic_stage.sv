// One CIC integrator or comb stage shared by all streams, with the add split in two halves.
module eu_cic_stage #(
    parameter int unsigned Streams   = 16,
    parameter int unsigned TagWidth  = 6,    // stream number in the low bits
    parameter int unsigned HalfWidth = 27,
    parameter int unsigned Drop      = 0,    // low bits pruned, read and driven as zero
    parameter bit          Comb      = 1'b0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // low half, then the high half of the same stream one cycle later
    input  logic                 valid_i,
    input  logic                 pass_i,   // forward the input and keep it as the state
    input  logic [ TagWidth-1:0] tag_i,
    input  logic [HalfWidth-1:0] low_i,
    input  logic [HalfWidth-1:0] high_i,
    output logic                 valid_o,
    output logic [ TagWidth-1:0] tag_o,
    output logic [HalfWidth-1:0] low_o,
    output logic [HalfWidth-1:0] high_o
);

  localparam int unsigned StreamWidth = $clog2(Streams);
  localparam int unsigned KeepWidth = HalfWidth - Drop;

  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [KeepWidth-1:0] keep_t;

  keep_t [    Streams-1:0] state_low_q;
  half_t [    Streams-1:0] state_high_q;
  logic  [StreamWidth-1:0] stream_in;
  logic  [StreamWidth-1:0] stream_q;
  keep_t                   low_in;
  keep_t                   operand_low;
  half_t                   operand_high;
  logic  [    KeepWidth:0] sum_low;
  half_t                   sum_high;
  logic                    carry_q;
  logic                    pass_q;
  keep_t                   low_kept_q;

  assign stream_in    = tag_i[StreamWidth-1:0];
  assign stream_q     = tag_o[StreamWidth-1:0];
  assign low_in       = low_i[HalfWidth-1:Drop];

  // A comb subtracts its delayed input as the sum with the complement plus one.
  assign operand_low  = pass_i ? '0 : Comb ? ~state_low_q[stream_in] : state_low_q[stream_in];
  assign operand_high = pass_q ? '0 : Comb ? ~state_high_q[stream_q] : state_high_q[stream_q];
  assign sum_low      = {1'b0, low_in} + {1'b0, operand_low} + (KeepWidth + 1)'(Comb && !pass_i);
  assign sum_high     = high_i + operand_high + half_t'(carry_q);

  if (Drop == 0) begin : g_full
    assign low_o = low_kept_q;
  end else begin : g_pruned
    assign low_o = {low_kept_q, {Drop{1'b0}}};
  end

  // LOW HALF
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o     <= 1'b0;
      tag_o       <= '0;
      low_kept_q  <= '0;
      carry_q     <= 1'b0;
      pass_q      <= 1'b0;
      state_low_q <= '0;
    end else begin
      valid_o <= valid_i;
      if (valid_i) begin
        tag_o                  <= tag_i;
        low_kept_q             <= sum_low[KeepWidth-1:0];
        carry_q                <= sum_low[KeepWidth];
        pass_q                 <= pass_i;
        state_low_q[stream_in] <= Comb ? low_in : sum_low[KeepWidth-1:0];
      end
    end
  end

  // HIGH HALF
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_o       <= '0;
      state_high_q <= '0;
    end else if (valid_o) begin
      high_o                 <= sum_high;
      state_high_q[stream_q] <= Comb ? high_i : sum_high;
    end
  end

  // ASSERTIONS
  // Yosys reads no implications, so synthesis skips them.
`ifndef SYNTHESIS
  stream_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> 32'(stream_in) < Streams)
  else $error("eu_cic_stage stream out of range");
`endif

endmodule
