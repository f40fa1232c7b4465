// Saturating event counter for the status registers.
module eu_regs_count #(
    parameter int unsigned Width = 32,
    parameter int unsigned Step  = 1    // added per event
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             event_i,
    output logic [Width-1:0] count_o
);

  localparam logic [Width-1:0] Top = '1;
  localparam logic [Width-1:0] Increment = Width'(Step);
  localparam logic [Width-1:0] LastBelow = Top - Increment;  // highest count that still adds

  logic [Width-1:0] count_q;
  logic             room;

  // The compare uses a constant, so it runs beside the add.
  assign room = count_q <= LastBelow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (event_i) begin
      count_q <= room ? count_q + Increment : Top;
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
  initial begin
    assert (Step >= 1 && Width'(Step) == Step)
    else $error("eu_regs_count step %0d does not fit %0d bits", Step, Width);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !event_i |=> $stable(count_q))
  else $error("eu_regs_count moved without an event");
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_i && room |=> count_q == $past(
      count_q
  ) + Increment)
  else $error("eu_regs_count event not added");
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_i && !room |=> count_q == Top)
  else $error("eu_regs_count did not saturate");
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == Top |=> count_q == Top)
  else $error("eu_regs_count left its saturated value");

endmodule
