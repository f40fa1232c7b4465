// Output queue behind a fixed pipeline of the correlation by transforms.
module eu_dr_xqueue #(
    parameter type         data_t = logic,
    parameter int unsigned Stages = 3,      // pipeline stages ahead of the queue
    parameter int unsigned Depth  = 8
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               take_i,         // an item enters the pipeline
    output logic               room_o,
    output logic  [Stages-2:0] stage_valid_o,  // stages ahead of the last
    input  data_t              data_i,         // result of the last stage
    output logic               valid_o,
    input  logic               ready_i,
    output data_t              data_o,
    output logic               empty_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic [CountWidth-1:0] fifo_count;
  logic                  fifo_full;
  logic                  fifo_empty;
  logic [    Stages-1:0] stage_valid_q;
  logic [          31:0] in_flight;

  // Every item in the pipeline has a queue entry reserved, so the pipeline never stalls.
  always_comb begin
    in_flight = 32'(fifo_count);
    for (int stage = 0; stage < Stages; stage++) begin
      in_flight = in_flight + 32'(stage_valid_q[stage]);
    end
  end

  assign room_o = in_flight < Depth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (flush_i) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], take_i};
    end
  end

  assign stage_valid_o = stage_valid_q[Stages-2:0];

  eu_fifo #(
      .Width($bits(data_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (stage_valid_q[Stages-1]),
      .data_i (data_i),
      .full_o (fifo_full),
      .pop_i  (valid_o && ready_i),
      .data_o (data_o),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  assign valid_o = !fifo_empty;
  assign empty_o = fifo_empty && (stage_valid_q == '0);

  // ASSERTIONS
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stage_valid_q[Stages-1] && fifo_full))
  else $error("%m queue overflow");

endmodule
