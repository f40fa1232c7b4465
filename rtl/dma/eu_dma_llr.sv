// LLR byte packer of the DMA, clipped to the descriptor's LLR buffer size.
module eu_dma_llr
  import eu_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,      // new job
    input  logic         [31:0] size_i,       // bytes
    input  logic                enable_i,     // a job is loaded and not completing
    input  logic                flush_i,      // write out a partial word
    input  eu_llr_beat_t        llr_i,
    output logic                llr_ready_o,
    output logic                push_o,
    output data_t               data_o,
    output strb_t               strb_o,
    input  logic                full_i,
    output logic                idle_o,
    output logic         [31:0] offered_o,    // LLRs seen, dropped ones included
    output logic         [31:0] kept_o,       // LLRs written
    output logic                overflow_o
);

  logic [127:0] hold_q;
  logic [  4:0] hold_count_q;
  logic [ 31:0] room_q;
  logic [ 31:0] offered_q;
  logic         overflow_q;
  logic         accept;
  logic [  4:0] fit;
  logic [127:0] masked;
  logic [255:0] merged;
  logic [  5:0] total;
  logic         flush_now;

  assign llr_ready_o = enable_i && !full_i;
  assign accept      = llr_i.valid && llr_ready_o;

  // BYTES THAT STILL FIT
  always_comb begin
    fit = llr_i.count;
    if (room_q[31:5] == '0 && room_q[4:0] < llr_i.count) fit = room_q[4:0];
  end

  always_comb begin
    for (int b = 0; b < StrbWidth; b++) begin
      masked[8*b+:8] = (5'(b) < fit) ? llr_i.data[8*b+:8] : 8'd0;
    end
  end

  // PACKING
  assign merged    = ({128'd0, masked} << {hold_count_q, 3'd0}) | {128'd0, hold_q};
  assign total     = 6'(hold_count_q) + 6'(fit);
  assign flush_now = flush_i && !accept && (hold_count_q != '0) && !full_i;

  always_comb begin
    push_o = 1'b0;
    data_o = merged[127:0];
    strb_o = '1;
    if (accept && total >= 6'd16) begin
      push_o = 1'b1;
    end else if (flush_now) begin
      push_o = 1'b1;
      data_o = hold_q;
      for (int b = 0; b < StrbWidth; b++) strb_o[b] = 5'(b) < hold_count_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= '0;
      hold_count_q <= '0;
      room_q       <= '0;
      offered_q    <= '0;
      overflow_q   <= 1'b0;
    end else if (start_i) begin
      hold_q       <= '0;
      hold_count_q <= '0;
      room_q       <= size_i;
      offered_q    <= '0;
      overflow_q   <= 1'b0;
    end else if (accept) begin
      room_q    <= room_q - 32'(fit);
      offered_q <= offered_q + 32'(llr_i.count);
      if (fit != llr_i.count) overflow_q <= 1'b1;
      if (total >= 6'd16) begin
        hold_q       <= merged[255:128];
        hold_count_q <= 5'(total - 6'd16);
      end else begin
        hold_q       <= merged[127:0];
        hold_count_q <= 5'(total);
      end
    end else if (flush_now) begin
      hold_q       <= '0;
      hold_count_q <= '0;
    end
  end

  assign idle_o     = (hold_count_q == '0);
  assign offered_o  = offered_q;
  assign kept_o     = size_i - room_q;
  assign overflow_o = overflow_q;

  // ASSERTIONS
  // The combiner drops an LLR word not yet taken when its job is aborted, so the valid may fall
  // without a handshake and only a change under a held valid is flagged.
  llr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      llr_i.valid && !llr_ready_o
  ) || !llr_i.valid || llr_i == $past(
      llr_i
  ))
  else $error("eu_dma_llr LLR beat changed while stalled");
  llr_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !llr_i.valid || (llr_i.count >= 5'd1 && llr_i.count <= 5'd16))
  else $error("eu_dma_llr LLR beat count out of range");
  hold_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_count_q < 5'd16)
  else $error("eu_dma_llr packer holds a full word");

endmodule
