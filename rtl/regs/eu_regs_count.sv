// Saturating event counter for the status registers.
module eu_regs_count #(
    parameter int unsigned Width      = 32,
    parameter int unsigned Step       = 1,   // added per event
    parameter int unsigned EventWidth = 1    // events in one cycle, given as a count
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [EventWidth-1:0] event_i,
    output logic [     Width-1:0] count_o
);

  localparam int unsigned MaxEvents = (1 << EventWidth) - 1;
  localparam longint unsigned Top = (Width >= 64) ? '1 : (64'd1 << Width) - 1;

  logic [  Width-1:0] count_q;
  logic [  Width-1:0] increment;
  logic [MaxEvents:0] room_for;  // the count can take that many events
  logic               room;

  // Each event count has its own constant limit, so the compare runs beside the add.
  assign room_for[0] = 1'b1;
  for (genvar events = 1; events <= MaxEvents; events++) begin : g_limit
    localparam longint unsigned Added = longint'(events) * longint'(Step);
    if (Added <= Top) begin : g_fits
      assign room_for[events] = count_q <= Width'(Top - Added);
    end else begin : g_over
      assign room_for[events] = 1'b0;
    end
  end

  assign increment = Width'(event_i) * Width'(Step);
  assign room      = room_for[event_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (event_i != '0) begin
      count_q <= room ? count_q + increment : Width'(Top);
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
  initial begin
    assert (Step >= 1 && Width'(Step) == Step)
    else $error("eu_regs_count step %0d does not fit %0d bits", Step, Width);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) event_i == '0 |=> $stable(count_q))
  else $error("eu_regs_count moved without an event");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   event_i != '0 && room |=> count_q == $past(
      count_q
  ) + $past(
      increment
  ))
  else $error("eu_regs_count events not added");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   event_i != '0 && !room |=> count_q == Width'(Top))
  else $error("eu_regs_count did not saturate");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count_q == Width'(Top) |=> count_q == Width'(Top))
  else $error("eu_regs_count left its saturated value");

endmodule
