// Write engine of the DMA: picks ready bursts, reads their beats ahead in AW order, sorts B.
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
    output logic     [         NumSources-1:0]      src_pop_o,    // read of a beat
    input  data_t                                   src_data_i,   // beat read in the last cycle
    input  strb_t                                   src_strb_i,
    output logic                                    b_valid_o,
    output logic     [ $clog2(NumSources)-1:0]      b_source_o,
    output logic                                    b_error_o,
    output logic     [$clog2(RespDepth+1)-1:0]      in_flight_o,  // taken and not yet answered
    output mem_req_t                                wr_req_o,
    input  mem_rsp_t                                wr_rsp_i
);

  localparam int unsigned SourceWidth = $clog2(NumSources);
  localparam int unsigned FlightWidth = $clog2(RespDepth + 1);
  localparam int unsigned MaxOpen = 3;  // bursts taken and not yet sent on W
  localparam int unsigned OutDepth = 3;  // read-ahead beats

  typedef logic [SourceWidth-1:0] source_t;
  typedef logic [2:0] burst_count_t;

  // ADDRESS STAGE
  logic         [ NumSources-1:0] grant;
  source_t                        grant_source;
  logic                           load;
  logic                           aw_valid_q;
  addr_t                          aw_addr_q;
  logic         [            3:0] aw_len_q;
  source_t                        aw_source_q;
  logic                           aw_fire;
  logic         [FlightWidth-1:0] in_flight_q;
  burst_count_t                   open_q;  // taken, W last not yet sent
  burst_count_t                   aw_ahead_q;  // AW sent, W last not yet sent
  burst_count_t                   primed_q;  // first beat read, W last not yet sent
  logic                           aw_offer;
  logic                           aw_valid_d;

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
  assign load       = !aw_valid_q && (src_valid_i != '0) && (open_q < burst_count_t'(MaxOpen))
                      && (in_flight_q < FlightWidth'(RespDepth));
  assign src_take_o = load ? grant : '0;
  assign aw_fire = aw_offer && wr_rsp_i.aw_ready;

  assign aw_valid_d = load || (aw_valid_q && !aw_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q  <= 1'b0;
      aw_addr_q   <= '0;
      aw_len_q    <= '0;
      aw_source_q <= '0;
    end else begin
      aw_valid_q <= aw_valid_d;
      if (load) begin
        aw_addr_q   <= src_addr_i[grant_source];
        aw_len_q    <= src_len_i[grant_source];
        aw_source_q <= grant_source;
      end
    end
  end

  // READ AHEAD IN AW ORDER
  // Beats are read from their source as soon as a burst is taken and wait in a short queue, so W
  // carries a beat in every cycle while the source's read takes one. A beat is read only while
  // the queue has room for every read in flight, which keeps W_READY off the read enables.
  logic          order_full;
  logic          order_empty;
  logic    [2:0] order_count;
  source_t       read_source;
  logic    [3:0] read_len;
  logic    [3:0] read_beat_q;
  logic          read_last;
  logic          read;
  logic          read_pending_q;
  logic          read_pending_last_q;
  logic          out_full;
  logic          out_empty;
  logic    [1:0] out_count;
  data_t         out_data;
  strb_t         out_strb;
  logic          w_last;
  logic          w_fire;

  eu_fifo #(
      .Width(SourceWidth + 4),
      .Depth(4)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (load),
      .data_i ({grant_source, src_len_i[grant_source]}),
      .full_o (order_full),
      .pop_i  (read && read_last),
      .data_o ({read_source, read_len}),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  assign read_last = (read_beat_q == read_len);
  assign read = !order_empty && (32'(out_count) + 32'(read_pending_q) < OutDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_beat_q         <= '0;
      read_pending_q      <= 1'b0;
      read_pending_last_q <= 1'b0;
    end else begin
      read_pending_q      <= read;
      read_pending_last_q <= read && read_last;
      if (read) begin
        read_beat_q <= read_last ? 4'd0 : read_beat_q + 4'd1;
      end
    end
  end

  always_comb begin
    src_pop_o = '0;
    if (read) src_pop_o[read_source] = 1'b1;
  end

  eu_fifo #(
      .Width(DataWidth + StrbWidth + 1),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (read_pending_q),
      .data_i ({src_data_i, src_strb_i, read_pending_last_q}),
      .full_o (out_full),
      .pop_i  (w_fire),
      .data_o ({out_data, out_strb, w_last}),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  // The port rule wants a burst's W beats back to back from the cycle after its AW. The AW is
  // therefore offered only once the first beat has been read, and from then on the read-ahead
  // keeps the queue from running dry. The head beat goes out only after the AW of its burst.
  // Both valids are decoded from the next counts into flops, so they keep their cycle.
  logic               aw_offer_q;
  logic               w_valid_q;
  burst_count_t       aw_ahead_d;
  burst_count_t       primed_d;
  logic         [1:0] out_count_d;

  assign aw_offer = aw_offer_q;
  assign w_fire = w_valid_q && wr_rsp_i.w_ready;

  assign aw_ahead_d = aw_ahead_q + burst_count_t'(aw_fire) - burst_count_t'(w_fire && w_last);
  assign primed_d    = primed_q + burst_count_t'(read && read_beat_q == '0)
                       - burst_count_t'(w_fire && w_last);
  assign out_count_d = out_count + 2'(read_pending_q) - 2'(w_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= '0;
      aw_ahead_q <= '0;
      primed_q   <= '0;
      aw_offer_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      open_q     <= open_q + burst_count_t'(load) - burst_count_t'(w_fire && w_last);
      aw_ahead_q <= aw_ahead_d;
      primed_q   <= primed_d;
      aw_offer_q <= aw_valid_d && (primed_d > aw_ahead_d);
      w_valid_q  <= (out_count_d != '0) && (aw_ahead_d != '0);
    end
  end

  // RESPONSES IN ORDER
  logic                              resp_empty;
  logic                              resp_full;
  source_t                           resp_source;
  logic                              b_fire;
  logic    [$clog2(RespDepth+1)-1:0] resp_count;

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
    wr_req_o.aw_valid = aw_offer;
    wr_req_o.aw_addr  = aw_addr_q;
    wr_req_o.aw_len   = aw_len_q;
    wr_req_o.w_valid  = w_valid_q;
    wr_req_o.w_data   = out_data;
    wr_req_o.w_strb   = out_strb;
    wr_req_o.w_last   = w_last;
    wr_req_o.b_ready  = 1'b1;
    wr_req_o.r_ready  = 1'b1;
  end

  // ASSERTIONS
  b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_rsp_i.b_valid || !resp_empty)
  else $error("eu_dma_wr B response with no write outstanding");
  order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load || !order_full)
  else $error("eu_dma_wr W order queue overflow");
  out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_pending_q || !out_full)
  else $error("eu_dma_wr read-ahead queue overflow");
  order_within_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_count <= open_q)
  else $error("eu_dma_wr more bursts to read than bursts taken");
  w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_ahead_q <= primed_q && primed_q <= open_q)
  else $error("eu_dma_wr address sent before the first beat was read");
  w_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_ahead_q != '0 |-> !out_empty)
  else $error("eu_dma_wr gap in the W beats of a burst whose address was sent");
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      aw_offer && !wr_rsp_i.aw_ready
  ) || (aw_offer && aw_addr_q == $past(
      aw_addr_q
  ) && aw_len_q == $past(
      aw_len_q
  )))
  else $error("eu_dma_wr AW changed while stalled");
  valids_match_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_offer_q == (aw_valid_q && primed_q > aw_ahead_q)
      && w_valid_q == (!out_empty && aw_ahead_q != '0))
  else $error("eu_dma_wr registered valids disagree with the burst counts");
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
