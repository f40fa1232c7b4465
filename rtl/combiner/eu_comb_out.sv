// Output queues of the combiner: LLR queue with the end marker, packer and symbol snapshot.
module eu_comb_out
  import eu_pkg::*;
  import eu_comb_pkg::*;
#(
    parameter  int unsigned LlrDepth  = 64,
    parameter  int unsigned SnapDepth = 64,
    localparam int unsigned LlrBits   = $clog2(LlrDepth + 1),
    localparam int unsigned SnapBits  = $clog2(SnapDepth + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        start_i,       // block command taken
    input  logic                        start_last_i,  // it is the last block of the job
    input  logic                        last_i,        // the running block is the last
    input  logic                        marker_i,      // block done, send the end marker
    // demapper and equalizer
    input  logic                        llr_push_i,
    input  llr_group_t                  llr_group_i,
    input  logic                        snap_push_i,
    input  logic         [        63:0] snap_data_i,
    // queue state for the credits and the block end
    output logic         [ LlrBits-1:0] llr_count_o,
    output logic         [SnapBits-1:0] snap_count_o,
    output logic                        idle_o,
    // DMA
    output eu_llr_beat_t                llr_o,
    input  logic                        llr_ready_i,
    output logic                        snap_valid_o,
    output logic         [        63:0] snap_data_o,
    input  logic                        snap_ready_i
);

  // LLR QUEUE AND PACKER
  logic              llr_fifo_empty;
  logic              llr_fifo_full;
  logic              snap_fifo_empty;
  logic              snap_slice_ready;
  logic       [63:0] snap_fifo_out;
  logic              pack_idle;
  logic              pack_ready;
  logic              marker_push;
  logic              marker_sent_q;
  llr_group_t        llr_fifo_in;
  llr_group_t        llr_fifo_out;

  assign marker_push = marker_i && !marker_sent_q && !llr_fifo_full;
  assign llr_fifo_in = marker_push ? '{llr: '0, count: 3'd0, marker: 1'b1} : llr_group_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_sent_q <= 1'b0;
    end else if (start_i) begin
      marker_sent_q <= !start_last_i;
    end else if (marker_push) begin
      marker_sent_q <= 1'b1;
    end
  end

  // Both queues of the combiner sit in register file macros, where 64 words cost about a
  // fifth of the area that flops with their read mux take.
  eu_fifo #(
      .Width ($bits(llr_group_t)),
      .Depth (LlrDepth),
      .UseRam(1'b1)
  ) u_llr_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (llr_push_i || marker_push),
      .data_i (llr_fifo_in),
      .full_o (llr_fifo_full),
      .pop_i  (pack_ready && !llr_fifo_empty),
      .data_o (llr_fifo_out),
      .empty_o(llr_fifo_empty),
      .count_o(llr_count_o)
  );

  eu_comb_pack u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .valid_i    (!llr_fifo_empty),
      .group_i    (llr_fifo_out),
      .ready_o    (pack_ready),
      .llr_o      (llr_o),
      .llr_ready_i(llr_ready_i),
      .idle_o     (pack_idle)
  );

  // SNAPSHOT
  eu_fifo #(
      .Width (64),
      .Depth (SnapDepth),
      .UseRam(1'b1)
  ) u_snap_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (snap_push_i),
      .data_i (snap_data_i),
      .full_o (),
      .pop_i  (snap_slice_ready && !snap_fifo_empty),
      .data_o (snap_fifo_out),
      .empty_o(snap_fifo_empty),
      .count_o(snap_count_o)
  );

  eu_comb_slice #(
      .data_t(logic [63:0])
  ) u_snap_slice (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(!snap_fifo_empty),
      .ready_o(snap_slice_ready),
      .data_i (snap_fifo_out),
      .valid_o(snap_valid_o),
      .ready_i(snap_ready_i),
      .data_o (snap_data_o)
  );

  assign idle_o = llr_fifo_empty && snap_fifo_empty && !snap_valid_o && marker_sent_q
                  && (!last_i || pack_idle);

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(llr_push_i && llr_fifo_full))
  else $error("%m: LLR queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(snap_push_i && 32'(snap_count_o) == SnapDepth))
  else $error("%m: snapshot queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(llr_push_i && marker_push))
  else $error("%m: end marker beside a bin");

endmodule
