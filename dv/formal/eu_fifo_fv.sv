// Proof harness of eu_fifo with free stimulus and one followed value.
module eu_fifo_fv #(
    parameter int unsigned Width  = 4,
    parameter int unsigned Depth  = 4,
    parameter bit          UseRam = 1'b0
) (
    input logic             clk_i,
    input logic             flush_i,
    input logic             push_i,
    input logic [Width-1:0] data_i,
    input logic             pop_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  rst_ni = 1'b0;
  logic                  full;
  logic [     Width-1:0] data_out;
  logic                  empty;
  logic [CountWidth-1:0] count;
  logic                  tracked_free;
  logic [     Width-1:0] tracked;  // free initial value, then held

  // One reset cycle, then free running.
  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  always_ff @(posedge clk_i) tracked <= tracked;

  eu_fifo #(
      .Width (Width),
      .Depth (Depth),
      .UseRam(UseRam)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (data_out),
      .empty_o(empty),
      .count_o(count)
  );

  eu_fifo_props #(
      .Width(Width),
      .Depth(Depth)
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .push_i        (push_i),
      .data_i        (data_i),
      .full_o        (full),
      .pop_i         (pop_i),
      .data_o        (data_out),
      .empty_o       (empty),
      .count_o       (count),
      .tracked_i     (tracked),
      .tracked_free_o(tracked_free)
  );

  // LEGAL USE
  always_comb begin
    if (rst_ni) begin
      assume (!(push_i && full));
      assume (!(pop_i && empty));
    end
  end

  // The followed value is pushed again only after it has left.
  always_comb begin
    if (rst_ni && !tracked_free && push_i && !full) assume (data_i != tracked);
  end

endmodule
