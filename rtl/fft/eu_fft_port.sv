// Registered client port of the FFT engine.
module eu_fft_port #(
    parameter type fft_req_t = eu_pkg::eu_fft_req_t,
    parameter type fft_rsp_t = eu_pkg::eu_fft_rsp_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  fft_req_t              req_i,
    output fft_rsp_t              rsp_o,
    // engine side
    output logic                  cmd_valid_o,
    output logic            [3:0] cmd_log2n_o,
    output logic                  cmd_inverse_o,
    input  logic                  cmd_take_i,
    output logic                  in_valid_o,
    output eu_pkg::cplx18_t       in_data_o,
    input  logic                  in_take_i,
    input  logic                  out_valid_i,
    output logic                  out_ready_o,
    input  eu_pkg::cplx18_t       out_data_i,
    input  logic                  out_last_i,
    input  logic signed     [6:0] out_exp_i,
    output logic                  out_held_o
);

  import eu_pkg::cplx18_t;

  localparam int unsigned InDepth = 3;
  localparam int unsigned InCountWidth = $clog2(InDepth + 1);
  localparam int unsigned WordWidth = 2 * eu_pkg::FftDataWidth;

  typedef struct packed {
    cplx18_t           data;
    logic              last;
    logic signed [6:0] exp;
  } out_word_t;

  // COMMAND REGISTER
  // The command is sampled every cycle and cmd_ready follows a take by one cycle. The two
  // samples after a take still show the client's accepted command, so they are masked.
  logic       cmd_valid_q;
  logic [3:0] cmd_log2n_q;
  logic       cmd_inverse_q;
  logic       cmd_ready_q;
  logic       cmd_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_ready_q <= 1'b0;
      cmd_done_q  <= 1'b0;
    end else begin
      cmd_valid_q <= req_i.cmd_valid;
      cmd_ready_q <= cmd_take_i;
      cmd_done_q  <= cmd_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_log2n_q   <= req_i.cmd_log2n;
    cmd_inverse_q <= req_i.cmd_inverse;
  end

  assign cmd_valid_o   = cmd_valid_q && !cmd_ready_q && !cmd_done_q;
  assign cmd_log2n_o   = cmd_log2n_q;
  assign cmd_inverse_o = cmd_inverse_q;

  // INPUT STAGE AND QUEUE
  // The point and its valid are captured unqualified and pushed a cycle later. Ready counts a
  // point in the stage whenever ready was high, so in_valid meets nothing but a flop.
  logic                       stage_valid_q;
  logic                       stage_ready_q;
  cplx18_t                    stage_data_q;
  logic                       in_push;
  logic                       in_full;
  logic                       in_empty;
  logic    [InCountWidth-1:0] in_count;
  logic                       in_ready_q;
  logic    [InCountWidth-1:0] in_count_next;

  assign in_push = stage_valid_q && stage_ready_q;
  assign in_count_next = in_count + InCountWidth'(in_push) - InCountWidth'(in_take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_ready_q <= 1'b0;
    end else begin
      stage_valid_q <= req_i.in_valid;
      stage_ready_q <= in_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_data_q <= req_i.in_data;
  end

  eu_fifo #(
      .Width(WordWidth),
      .Depth(InDepth)
  ) u_in_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (in_push),
      .data_i (stage_data_q),
      .full_o (in_full),
      .pop_i  (in_take_i),
      .data_o (in_data_o),
      .empty_o(in_empty),
      .count_o(in_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= 32'(in_count_next) + 32'(in_ready_q) < InDepth;
    end
  end

  assign in_valid_o = !in_empty;

  // OUTPUT SLICE
  out_word_t out_word;
  out_word_t rsp_word;
  logic      rsp_valid;

  assign out_word = '{data: out_data_i, last: out_last_i, exp: out_exp_i};

  eu_skid #(
      .data_t(out_word_t)
  ) u_out_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(out_valid_i),
      .ready_o(out_ready_o),
      .data_i (out_word),
      .valid_o(rsp_valid),
      .ready_i(req_i.out_ready),
      .data_o (rsp_word)
  );

  assign out_held_o = rsp_valid;

  // CLIENT RESPONSE
  always_comb begin
    rsp_o           = '0;
    rsp_o.cmd_ready = cmd_ready_q;
    rsp_o.in_ready  = in_ready_q;
    rsp_o.out_valid = rsp_valid;
    rsp_o.out_data  = rsp_word.data;
    rsp_o.out_last  = rsp_word.last;
    rsp_o.out_exp   = rsp_word.exp;
  end

  // ASSERTIONS
  in_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(in_push && in_full && !in_take_i))
  else $error("eu_fft_port input queue overflow");
  in_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_take_i || !in_empty)
  else $error("eu_fft_port input taken from an empty queue");
  cmd_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cmd_take_i || cmd_valid_o)
  else $error("eu_fft_port command taken without a request");
  cmd_ready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cmd_ready_q || req_i.cmd_valid)
  else $error("eu_fft_port client withdrew a taken command");

endmodule
