// Descriptor fetch with one-deep prefetch from the host's descriptor ring.
module eu_dma_fetch
  import eu_pkg::*;
#(
    parameter type mem_req_t = eu_mem_req_t,
    parameter type mem_rsp_t = eu_mem_rsp_t
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  addr_t           desc_base_i,
    input  logic     [15:0] index_mask_i,  // ring size minus one
    input  logic     [15:0] desc_tail_i,
    input  logic            desc_clear_i,
    input  logic            stop_i,        // write-back error, fetch nothing more
    output logic            desc_valid_o,
    output eu_desc_t        desc_o,
    input  logic            desc_take_i,
    output logic            desc_error_o,
    output logic            error_next_o,  // desc_error_o of the next cycle
    output mem_req_t        rd_req_o,
    input  mem_rsp_t        rd_rsp_i
);

  localparam int unsigned DescBeats = 4;
  localparam int unsigned DescWidth = $bits(eu_desc_t);

  logic     [         15:0] fetch_index_q;
  logic                     ar_valid_q;
  logic                     in_flight_q;
  logic     [          1:0] beat_q;
  logic                     beat_error_q;
  data_t    [DescBeats-2:0] beats_q;
  logic                     error_q;
  logic                     error_d;
  logic                     desc_valid_q;
  addr_t                    ar_addr_q;
  logic                     held_push;
  logic                     r_fire;
  logic                     r_done;
  eu_desc_t                 fetched;
  logic                     held_full;
  logic                     held_empty;
  logic     [          1:0] held_count;
  logic                     start_fetch;

  // REQUEST
  // At most two descriptors are held, counting the one in flight.
  assign start_fetch = !ar_valid_q && !in_flight_q && !error_q && !stop_i
                       && (fetch_index_q != desc_tail_i) && !held_full;

  // The address is taken with the request, because desc_base_i and the index hold still
  // until the AR is accepted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q  <= 1'b0;
      ar_addr_q   <= '0;
      in_flight_q <= 1'b0;
    end else begin
      if (start_fetch) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= desc_base_i + (addr_t'(fetch_index_q) << 7);
      end else if (ar_valid_q && rd_rsp_i.ar_ready) begin
        ar_valid_q  <= 1'b0;
        in_flight_q <= 1'b1;
      end
      if (r_done) in_flight_q <= 1'b0;
    end
  end

  // RESPONSE
  assign r_fire = rd_rsp_i.r_valid && in_flight_q;
  assign r_done = r_fire && rd_rsp_i.r_last;

  always_comb begin
    error_d = error_q;
    if (r_done) begin
      if (beat_error_q || rd_rsp_i.r_resp != AxiRespOkay) begin
        error_d = 1'b1;
      end
    end else if (desc_clear_i) begin
      error_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q        <= '0;
      beat_error_q  <= 1'b0;
      fetch_index_q <= '0;
      error_q       <= 1'b0;
    end else begin
      if (r_fire) begin
        beat_q <= r_done ? 2'd0 : beat_q + 2'd1;
        beat_error_q <= r_done ? 1'b0 : beat_error_q || (rd_rsp_i.r_resp != AxiRespOkay);
      end
      if (r_done && !(beat_error_q || rd_rsp_i.r_resp != AxiRespOkay)) begin
        fetch_index_q <= (fetch_index_q + 16'd1) & index_mask_i;
      end
      error_q <= error_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire && !r_done) beats_q[beat_q] <= rd_rsp_i.r_data;
  end

  // HOST LAYOUT
  always_comb begin
    fetched              = '0;
    fetched.index        = fetch_index_q;
    fetched.llr_addr     = beats_q[0][39:0];
    fetched.cir_addr     = beats_q[0][64+:AddrWidth];
    fetched.stats_addr   = beats_q[1][39:0];
    fetched.snap_addr    = beats_q[1][64+:AddrWidth];
    fetched.scratch_addr = beats_q[2][39:0];
    fetched.llr_size     = beats_q[2][64+:32];
    fetched.cir_size     = beats_q[2][96+:32];
    fetched.stats_size   = rd_rsp_i.r_data[0+:32];
    fetched.snap_size    = rd_rsp_i.r_data[32+:32];
    fetched.scratch_size = rd_rsp_i.r_data[64+:32];
  end

  eu_fifo #(
      .Width(DescWidth),
      .Depth(2)
  ) u_held (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (held_push),
      .data_i (fetched),
      .full_o (held_full),
      .pop_i  (desc_take_i),
      .data_o (desc_o),
      .empty_o(held_empty),
      .count_o(held_count)
  );

  // PRESENTED DESCRIPTOR
  // The valid is the held queue's occupancy after this cycle's push and take, so it follows the
  // queue on the same edge as before.
  assign held_push = r_done && !beat_error_q && rd_rsp_i.r_resp == AxiRespOkay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
    end else begin
      desc_valid_q <= held_push || (held_count > 2'(desc_take_i && !held_empty));
    end
  end

  assign desc_valid_o = desc_valid_q;
  assign desc_error_o = error_q;
  assign error_next_o = error_d;

  always_comb begin
    rd_req_o          = '0;
    rd_req_o.ar_valid = ar_valid_q;
    rd_req_o.ar_addr  = ar_addr_q;
    rd_req_o.ar_len   = 4'(DescBeats - 1);
    rd_req_o.r_ready  = 1'b1;
    rd_req_o.b_ready  = 1'b1;
  end

  // ASSERTIONS
  r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_rsp_i.r_valid || in_flight_q)
  else $error("eu_dma_fetch R beat with no fetch in flight");
  last_on_fourth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !r_fire || (rd_rsp_i.r_last == (beat_q == 2'(DescBeats - 1))))
  else $error("eu_dma_fetch r_last on the wrong beat");
  take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !desc_take_i || desc_valid_o)
  else $error("eu_dma_fetch descriptor taken with none presented");
  held_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_done || !held_full)
  else $error("eu_dma_fetch more than two descriptors held");
  two_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(held_count) + 32'(in_flight_q || ar_valid_q) <= 32'd2)
  else $error("eu_dma_fetch more than two descriptors held");
  valid_matches_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_q == !held_empty)
  else $error("eu_dma_fetch descriptor valid disagrees with the held queue");
  address_of_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_fetch |=> ar_addr_q == $past(
      desc_base_i + (addr_t'(fetch_index_q) << 7)
  ))
  else $error("eu_dma_fetch descriptor read raised with the wrong address");
  address_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_q && !rd_rsp_i.ar_ready |=> ar_valid_q && $stable(
      ar_addr_q
  ))
  else $error("eu_dma_fetch descriptor read changed while stalled");
  desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      desc_valid_o && !desc_take_i
  ) || (desc_valid_o && desc_o == $past(
      desc_o
  )))
  else $error("eu_dma_fetch presented descriptor changed before it was taken");

endmodule
