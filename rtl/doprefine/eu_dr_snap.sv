// Snapshot correlation of the nine lags around a chosen peak, with its reference prefetch.
module eu_dr_snap
  import eu_pkg::*;
#(
    parameter  eu_cfg_t     Cfg       = EuCfgDefault,
    parameter  type         ref_req_t = eu_ref_rd_req_t,
    parameter  type         ref_rsp_t = eu_ref_rd_rsp_t,
    parameter  int unsigned ChunkLog2 = 4,
    localparam int unsigned SnapLen   = 9,
    localparam int unsigned CorrWidth = 37
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      start_i,
    input  logic                                      stop_i,
    input  logic                                      run_i,          // chunk running
    input  logic     [         12:0]                  len_i,          // reference length L
    input  logic                                      post_i,
    input  logic                                      bank_i,
    input  ch_mask_t                                  chan_mask_i,
    // span points
    input  logic                                      point_valid_i,
    output logic                                      point_ready_o,
    input  cplx16_t  [    NumCh-1:0]                  point_i,
    // reference reads
    output ref_req_t                                  ref_req_o,
    input  ref_rsp_t                                  ref_rsp_i,
    // finished snapshot: its parts' magnitude bits ORed, and reads of one lag
    output logic     [CorrWidth-1:0]                  spread_o,
    input  logic                                      read_i,
    input  logic     [          3:0]                  read_lag_i,
    output logic     [    NumCh-1:0][2*CorrWidth-1:0] read_data_o,
    output logic                                      busy_o
);

  localparam int unsigned LagWidth = ChunkLog2 + 1;
  localparam int unsigned RefFifoDepth = 4;

  if (SnapLen > (1 << ChunkLog2)) begin : g_chunk_check
    $error("eu_dr_snap needs a chunk of at least nine lags");
  end

  // LANES
  logic                                 point_ready;
  logic                                 ref_fifo_empty;
  logic                                 ref_pop;
  logic [        15:0]                  ref_word;
  logic                                 lag_valid;
  logic [LagWidth-1:0]                  lag;
  logic [   NumCh-1:0][2*CorrWidth-1:0] lag_corr;

  eu_dr_mac #(
      .Cfg      (Cfg),
      .ChunkLog2(ChunkLog2)
  ) u_mac (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .stop_i       (stop_i),
      .len_i        (len_i),
      .lags_i       (LagWidth'(SnapLen)),
      .chan_mask_i  (chan_mask_i),
      .point_valid_i(point_valid_i && run_i),
      .point_ready_o(point_ready),
      .point_i      (point_i),
      .ref_valid_i  (!ref_fifo_empty),
      .ref_ready_o  (ref_pop),
      .ref_re_i     (ref_word[7:0]),
      .ref_im_i     (ref_word[15:8]),
      .lag_valid_o  (lag_valid),
      .lag_o        (lag),
      .corr_o       (lag_corr),
      .read_i       (read_i),
      .read_lag_i   (ChunkLog2'(read_lag_i)),
      .read_data_o  (read_data_o),
      .busy_o       (busy_o)
  );

  assign point_ready_o = point_ready;

  // SPREAD
  // The snapshot stays in the lanes' accumulators, and the fine timing takes its common scale
  // from the bits that any part of a finished lag spans.
  logic [CorrWidth-1:0] spread_q;
  logic [CorrWidth-1:0] lag_spread;

  always_comb begin
    lag_spread = '0;
    for (int ch = 0; ch < NumCh; ch++) begin
      logic signed [CorrWidth-1:0] part_re;
      logic signed [CorrWidth-1:0] part_im;
      part_re = lag_corr[ch][2*CorrWidth-1:CorrWidth];
      part_im = lag_corr[ch][CorrWidth-1:0];
      lag_spread |= part_re ^ {CorrWidth{part_re[CorrWidth-1]}};
      lag_spread |= part_im ^ {CorrWidth{part_im[CorrWidth-1]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spread_q <= '0;
    end else if (start_i) begin
      spread_q <= '0;
    end else if (lag_valid) begin
      spread_q <= spread_q | lag_spread;
    end
  end

  assign spread_o = spread_q;

  // REFERENCE PREFETCH
  // Samples 0 to L - 1 of the span's reference, in order.
  logic [12:0] ref_next_q;
  logic [ 2:0] ref_in_flight_q;
  logic [ 2:0] ref_fifo_count;
  logic        ref_issue;
  logic        ref_fire;
  logic        ref_flush;

  assign ref_flush = start_i || stop_i;
  assign ref_issue = run_i && !stop_i && ref_next_q < len_i
                     && 3'(ref_fifo_count) + ref_in_flight_q < 3'(RefFifoDepth);
  assign ref_fire = ref_issue && ref_rsp_i.ready;

  always_comb begin
    ref_req_o       = '0;
    ref_req_o.valid = ref_issue;
    ref_req_o.post  = post_i;
    ref_req_o.bank  = bank_i;
    ref_req_o.addr  = ref_next_q[11:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_next_q      <= '0;
      ref_in_flight_q <= '0;
    end else begin
      if (start_i) begin
        ref_next_q <= '0;
      end else if (ref_fire) begin
        ref_next_q <= ref_next_q + 1'b1;
      end
      ref_in_flight_q <= ref_in_flight_q + 3'(ref_fire) - 3'(ref_rsp_i.valid);
    end
  end

  // Data of reads issued before a flush still arrives and is dropped.
  logic [2:0] ref_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_drop_q <= '0;
    end else if (ref_flush) begin
      ref_drop_q <= ref_in_flight_q - 3'(ref_rsp_i.valid);
    end else if (ref_rsp_i.valid && ref_drop_q != '0) begin
      ref_drop_q <= ref_drop_q - 1'b1;
    end
  end

  eu_fifo #(
      .Width(16),
      .Depth(RefFifoDepth)
  ) u_ref_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(ref_flush),
      .push_i (ref_rsp_i.valid && ref_drop_q == '0),
      .data_i ({ref_rsp_i.im, ref_rsp_i.re}),
      .full_o (),
      .pop_i  (ref_pop),
      .data_o (ref_word),
      .empty_o(ref_fifo_empty),
      .count_o(ref_fifo_count)
  );

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) lag_valid |-> lag < LagWidth'(SnapLen))
  else $error("%m: snapshot lag out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_rsp_i.valid |-> ref_in_flight_q != '0)
  else $error("%m: reference data with no read in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("%m: snapshot started while one runs");

endmodule
