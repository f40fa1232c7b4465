// Scoreboard of one followed word through eu_skid, with its occupancy checks.
module eu_skid_props #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic             ready_o,
    input  logic [Width-1:0] data_i,
    input  logic             valid_o,
    input  logic             ready_i,
    input  logic [Width-1:0] data_o,
    input  logic [Width-1:0] tracked_i,      // held constant
    output logic             tracked_free_o  // tracked value may be sent
);

  logic             in_fire;
  logic             out_fire;
  logic [      1:0] count_q;
  logic             inside_q;
  logic             ahead_q;  // a word sits in front of the followed one
  logic             stalled_q;
  logic [Width-1:0] stalled_data_q;

  assign in_fire        = valid_i && ready_o;
  assign out_fire       = valid_o && ready_i;
  assign tracked_free_o = !inside_q;

  // REFERENCE OCCUPANCY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 2'(in_fire) - 2'(out_fire);
    end
  end

  // FOLLOWED WORD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= 1'b0;
      ahead_q  <= 1'b0;
    end else if (inside_q) begin
      if (out_fire) begin
        inside_q <= ahead_q;
        ahead_q  <= 1'b0;
      end
    end else if (in_fire && data_i == tracked_i) begin
      inside_q <= 1'b1;
      ahead_q  <= (count_q == 2'd1) && !out_fire;
    end
  end

  // STALLED OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q      <= 1'b0;
      stalled_data_q <= '0;
    end else begin
      stalled_q      <= valid_o && !ready_i;
      stalled_data_q <= data_o;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  count_bounded :
  assert property (@(posedge clk_i) !rst_ni || count_q <= 2'd2);
  valid_matches :
  assert property (@(posedge clk_i) !rst_ni || valid_o == (count_q != '0));
  ready_matches :
  assert property (@(posedge clk_i) !rst_ni || ready_o == (count_q != 2'd2));
  output_held :
  assert property (@(posedge clk_i) !rst_ni || !stalled_q || (valid_o && data_o == stalled_data_q));
  tracked_on_time :
  assert property (@(posedge clk_i)
      !rst_ni || !(out_fire && inside_q && !ahead_q) || data_o == tracked_i);
  tracked_once :
  assert property (@(posedge clk_i)
      !rst_ni || !(out_fire && data_o == tracked_i) || (inside_q && !ahead_q));
`else
  count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 2'd2)
  else $error("eu_skid holds more than two words");
  valid_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (count_q != '0))
  else $error("eu_skid valid_o wrong at occupancy %0d", count_q);
  ready_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o == (count_q != 2'd2))
  else $error("eu_skid ready_o wrong at occupancy %0d", count_q);
  output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stalled_q |-> valid_o && data_o == stalled_data_q)
  else $error("eu_skid stalled output changed");
  tracked_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && inside_q && !ahead_q |-> data_o == tracked_i)
  else $error("eu_skid sent %h where %h was due", data_o, tracked_i);
  tracked_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && data_o == tracked_i |-> inside_q && !ahead_q)
  else $error("eu_skid sent %h early or twice", data_o);
`endif

endmodule
