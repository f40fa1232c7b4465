// Write engine of the DMA: picks ready bursts, keeps W in AW order and sorts B responses.
module eu_dma_wr
  import eu_pkg::*;
#(
    parameter type         mem_req_t  = eu_mem_req_t,
    parameter type         mem_rsp_t  = eu_mem_rsp_t,
    parameter int unsigned NumSources = 5,
    parameter int unsigned RespDepth  = 8              // bursts between AW and B
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic     [         NumSources-1:0]      src_valid_i,
    input  addr_t    [         NumSources-1:0]      src_addr_i,
    input  logic     [         NumSources-1:0][3:0] src_len_i,
    output logic     [         NumSources-1:0]      src_take_o,
    output logic     [         NumSources-1:0]      src_pop_o,
    input  data_t    [         NumSources-1:0]      src_data_i,
    input  strb_t    [         NumSources-1:0]      src_strb_i,
    output logic                                    b_valid_o,
    output logic     [ $clog2(NumSources)-1:0]      b_source_o,
    output logic                                    b_error_o,
    output logic     [$clog2(RespDepth+1)-1:0]      in_flight_o,  // taken and not yet answered
    output mem_req_t                                wr_req_o,
    input  mem_rsp_t                                wr_rsp_i
);

  localparam int unsigned SourceWidth = $clog2(NumSources);
  localparam int unsigned FlightWidth = $clog2(RespDepth + 1);

  typedef logic [SourceWidth-1:0] source_t;

  // ADDRESS STAGE
  logic    [         NumSources-1:0] grant;
  source_t                           grant_source;
  logic                              load;
  logic                              aw_valid_q;
  addr_t                             aw_addr_q;
  logic    [                    3:0] aw_len_q;
  source_t                           aw_source_q;
  logic                              aw_fire;
  logic    [        FlightWidth-1:0] in_flight_q;
  logic                              order_full;
  logic                              order_empty;
  logic    [                    2:0] order_count;
  source_t                           w_source;
  logic    [                    3:0] w_len;
  logic    [                    3:0] w_beat_q;
  logic                              w_fire;
  logic                              w_last;
  logic                              resp_empty;
  logic                              resp_full;
  source_t                           resp_source;
  logic                              b_fire;
  logic    [$clog2(RespDepth+1)-1:0] resp_count;

  eu_rr_arb #(
      .N(NumSources)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_valid_i),
      .gnt_o    (grant),
      .advance_i(load)
  );

  always_comb begin
    grant_source = '0;
    for (int s = 0; s < NumSources; s++) begin
      if (grant[s]) grant_source = source_t'(s);
    end
  end

  // A burst is taken only while the W order and response queues have room for it.
  assign load       = !aw_valid_q && (src_valid_i != '0) && (order_count < 3'd3)
                      && (in_flight_q < FlightWidth'(RespDepth));
  assign src_take_o = load ? grant : '0;
  assign aw_fire = aw_valid_q && wr_rsp_i.aw_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q  <= 1'b0;
      aw_addr_q   <= '0;
      aw_len_q    <= '0;
      aw_source_q <= '0;
    end else if (load) begin
      aw_valid_q  <= 1'b1;
      aw_addr_q   <= src_addr_i[grant_source];
      aw_len_q    <= src_len_i[grant_source];
      aw_source_q <= grant_source;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  // WRITE DATA IN AW ORDER
  eu_fifo #(
      .Width(SourceWidth + 4),
      .Depth(4)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (aw_fire),
      .data_i ({aw_source_q, aw_len_q}),
      .full_o (order_full),
      .pop_i  (w_fire && w_last),
      .data_o ({w_source, w_len}),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  assign w_last = (w_beat_q == w_len);
  assign w_fire = !order_empty && wr_rsp_i.w_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_last ? 4'd0 : w_beat_q + 4'd1;
    end
  end

  always_comb begin
    src_pop_o = '0;
    if (w_fire) src_pop_o[w_source] = 1'b1;
  end

  // RESPONSES IN ORDER
  eu_fifo #(
      .Width(SourceWidth),
      .Depth(RespDepth)
  ) u_resp_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (aw_fire),
      .data_i (aw_source_q),
      .full_o (resp_full),
      .pop_i  (b_fire),
      .data_o (resp_source),
      .empty_o(resp_empty),
      .count_o(resp_count)
  );

  assign b_fire     = wr_rsp_i.b_valid;
  assign b_valid_o  = b_fire;
  assign b_source_o = resp_source;
  assign b_error_o  = wr_rsp_i.b_resp != AxiRespOkay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + FlightWidth'(load) - FlightWidth'(b_fire);
    end
  end

  assign in_flight_o = in_flight_q;

  // PORT
  always_comb begin
    wr_req_o          = '0;
    wr_req_o.aw_valid = aw_valid_q;
    wr_req_o.aw_addr  = aw_addr_q;
    wr_req_o.aw_len   = aw_len_q;
    wr_req_o.w_valid  = !order_empty;
    wr_req_o.w_data   = src_data_i[w_source];
    wr_req_o.w_strb   = src_strb_i[w_source];
    wr_req_o.w_last   = w_last;
    wr_req_o.b_ready  = 1'b1;
    wr_req_o.r_ready  = 1'b1;
  end

  // ASSERTIONS
  b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_rsp_i.b_valid || !resp_empty)
  else $error("eu_dma_wr B response with no write outstanding");
  order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_fire || !order_full)
  else $error("eu_dma_wr W order queue overflow");
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      aw_valid_q && !wr_rsp_i.aw_ready
  ) || (aw_valid_q && aw_addr_q == $past(
      aw_addr_q
  ) && aw_len_q == $past(
      aw_len_q
  )))
  else $error("eu_dma_wr AW changed while stalled");
  resp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_fire || !resp_full)
  else $error("eu_dma_wr response queue overflow");
  resp_within_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_count <= in_flight_q)
  else $error("eu_dma_wr more responses owed than bursts taken");
  take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (src_take_o & (src_take_o - 1'b1)) == '0)
  else $error("eu_dma_wr more than one burst taken");

endmodule
