// Scoreboard of one followed word through eu_fifo, with its occupancy checks.
module eu_fifo_props #(
    parameter  int unsigned Width      = 8,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    input  logic                  full_o,
    input  logic                  pop_i,
    input  logic [     Width-1:0] data_o,
    input  logic                  empty_o,
    input  logic [CountWidth-1:0] count_o,
    input  logic [     Width-1:0] tracked_i,      // held constant
    output logic                  tracked_free_o  // tracked value may be pushed
);

  logic                  pushed;
  logic                  popped;
  logic [CountWidth-1:0] count_q;
  logic                  inside_q;
  logic [CountWidth-1:0] ahead_q;  // words in front of the followed one

  assign pushed         = push_i && !full_o && !flush_i;
  assign popped         = pop_i && !empty_o && !flush_i;
  assign tracked_free_o = !inside_q;

  // REFERENCE OCCUPANCY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountWidth'(pushed) - CountWidth'(popped);
    end
  end

  // FOLLOWED WORD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= 1'b0;
      ahead_q  <= '0;
    end else if (flush_i) begin
      inside_q <= 1'b0;
      ahead_q  <= '0;
    end else if (inside_q) begin
      if (popped) begin
        inside_q <= (ahead_q != '0);
        ahead_q  <= ahead_q - CountWidth'(ahead_q != '0);
      end
    end else if (pushed && data_i == tracked_i) begin
      inside_q <= 1'b1;
      ahead_q  <= count_o - CountWidth'(popped);
    end
  end

  // PROPERTIES
`ifdef FORMAL
  count_matches :
  assert property (@(posedge clk_i) !rst_ni || count_o == count_q);
  full_matches :
  assert property (@(posedge clk_i) !rst_ni || full_o == (32'(count_o) == Depth));
  empty_matches :
  assert property (@(posedge clk_i) !rst_ni || empty_o == (count_o == '0));
  count_bounded :
  assert property (@(posedge clk_i) !rst_ni || 32'(count_o) <= Depth);
  tracked_ahead :
  assert property (@(posedge clk_i) !rst_ni || !inside_q || ahead_q < count_o);
  tracked_on_time :
  assert property (@(posedge clk_i)
      !rst_ni || !(popped && inside_q && ahead_q == '0) || data_o == tracked_i);
  tracked_once :
  assert property (@(posedge clk_i)
      !rst_ni || !(popped && data_o == tracked_i) || (inside_q && ahead_q == '0));
`else
  count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == count_q)
  else $error("eu_fifo count %0d, reference %0d", count_o, count_q);
  full_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o == (32'(count_o) == Depth))
  else $error("eu_fifo full flag wrong at count %0d", count_o);
  empty_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o == (count_o == '0))
  else $error("eu_fifo empty flag wrong at count %0d", count_o);
  count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) <= Depth)
  else $error("eu_fifo count %0d past its depth", count_o);
  tracked_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inside_q |-> ahead_q < count_o)
  else $error("eu_fifo followed word lost from the occupancy");
  tracked_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      popped && inside_q && ahead_q == '0 |-> data_o == tracked_i)
  else $error("eu_fifo popped %h where %h was due", data_o, tracked_i);
  tracked_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      popped && data_o == tracked_i |-> inside_q && ahead_q == '0)
  else $error("eu_fifo popped %h early or twice", data_o);
`endif

endmodule
