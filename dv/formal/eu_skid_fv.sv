// Proof harness of eu_skid with a free source and sink and one followed value.
module eu_skid_fv #(
    parameter int unsigned Width = 4
) (
    input logic             clk_i,
    input logic             valid_i,
    input logic [Width-1:0] data_i,
    input logic             ready_i
);

  typedef logic [Width-1:0] word_t;

  logic  rst_ni = 1'b0;
  logic  ready;
  logic  valid_out;
  word_t data_out;
  logic  tracked_free;
  word_t tracked;  // free initial value, then held
  logic  offered_q;
  word_t offered_data_q;

  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  always_ff @(posedge clk_i) tracked <= tracked;

  eu_skid #(
      .data_t(word_t)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .ready_o(ready),
      .data_i (data_i),
      .valid_o(valid_out),
      .ready_i(ready_i),
      .data_o (data_out)
  );

  eu_skid_props #(
      .Width(Width)
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (valid_i),
      .ready_o       (ready),
      .data_i        (data_i),
      .valid_o       (valid_out),
      .ready_i       (ready_i),
      .data_o        (data_out),
      .tracked_i     (tracked),
      .tracked_free_o(tracked_free)
  );

  // SOURCE RULES
  always_ff @(posedge clk_i) begin
    offered_q      <= rst_ni && valid_i && !ready;
    offered_data_q <= data_i;
  end

  always_comb begin
    if (rst_ni && offered_q) assume (valid_i && data_i == offered_data_q);
    if (rst_ni && !tracked_free && valid_i && ready) assume (data_i != tracked);
  end

endmodule
