// Register slices on the AR, AW and W channels of the estimator's memory ports.
module eu_omp_slices #(
    parameter type mem_req_t = eu_pkg::eu_mem_req_t,
    parameter type mem_rsp_t = eu_pkg::eu_mem_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // Loader and writer side
    input  mem_req_t rd_req_i,
    output mem_rsp_t rd_rsp_o,
    input  mem_req_t wr_req_i,
    output mem_rsp_t wr_rsp_o,
    // Port side
    output mem_req_t rd_req_o,
    input  mem_rsp_t rd_rsp_i,
    output mem_req_t wr_req_o,
    input  mem_rsp_t wr_rsp_i
);

  import eu_pkg::*;

  typedef struct packed {
    addr_t      addr;
    logic [3:0] len;
  } burst_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } beat_t;

  // AR
  logic   ar_valid;
  logic   ar_ready;
  burst_t ar_burst;

  eu_skid #(
      .data_t(burst_t)
  ) u_ar_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rd_req_i.ar_valid),
      .ready_o(ar_ready),
      .data_i ('{addr: rd_req_i.ar_addr, len: rd_req_i.ar_len}),
      .valid_o(ar_valid),
      .ready_i(rd_rsp_i.ar_ready),
      .data_o (ar_burst)
  );

  always_comb begin
    rd_req_o          = rd_req_i;
    rd_req_o.ar_valid = ar_valid;
    rd_req_o.ar_addr  = ar_burst.addr;
    rd_req_o.ar_len   = ar_burst.len;
    rd_rsp_o          = rd_rsp_i;
    rd_rsp_o.ar_ready = ar_ready;
  end

  // AW AND W
  // The writer has a W burst in hand before it raises AW, and the W slice
  // passes beats at full rate, so the beats of a burst stay back to back.
  logic   aw_valid;
  logic   aw_ready;
  burst_t aw_burst;
  logic   w_valid;
  logic   w_ready;
  beat_t  w_beat;

  eu_skid #(
      .data_t(burst_t)
  ) u_aw_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wr_req_i.aw_valid),
      .ready_o(aw_ready),
      .data_i ('{addr: wr_req_i.aw_addr, len: wr_req_i.aw_len}),
      .valid_o(aw_valid),
      .ready_i(wr_rsp_i.aw_ready),
      .data_o (aw_burst)
  );

  eu_skid #(
      .data_t(beat_t)
  ) u_w_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wr_req_i.w_valid),
      .ready_o(w_ready),
      .data_i ('{data: wr_req_i.w_data, strb: wr_req_i.w_strb, last: wr_req_i.w_last}),
      .valid_o(w_valid),
      .ready_i(wr_rsp_i.w_ready),
      .data_o (w_beat)
  );

  always_comb begin
    wr_req_o          = wr_req_i;
    wr_req_o.aw_valid = aw_valid;
    wr_req_o.aw_addr  = aw_burst.addr;
    wr_req_o.aw_len   = aw_burst.len;
    wr_req_o.w_valid  = w_valid;
    wr_req_o.w_data   = w_beat.data;
    wr_req_o.w_strb   = w_beat.strb;
    wr_req_o.w_last   = w_beat.last;
    wr_rsp_o          = wr_rsp_i;
    wr_rsp_o.aw_ready = aw_ready;
    wr_rsp_o.w_ready  = w_ready;
  end

  // ASSERTIONS
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_o.ar_valid && !rd_rsp_i.ar_ready |=> rd_req_o.ar_valid && $stable(
      rd_req_o.ar_addr
  ))
  else $error("AR changed before it was taken");

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.aw_valid && !wr_rsp_i.aw_ready |=> wr_req_o.aw_valid && $stable(
      wr_req_o.aw_addr
  ))
  else $error("AW changed before it was taken");

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.w_valid && !wr_rsp_i.w_ready |=> wr_req_o.w_valid && $stable(
      wr_req_o.w_data
  ))
  else $error("W beat changed before it was taken");

endmodule
