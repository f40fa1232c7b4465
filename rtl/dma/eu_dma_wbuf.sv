// Burst buffer of one DMA output stream, offering 256-byte aligned bursts.
module eu_dma_wbuf
  import eu_pkg::*;
#(
    parameter int unsigned Depth = 16  // one full burst
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,        // new job, load the base address
    input  addr_t       base_i,
    input  logic        flush_i,        // job ended, offer partial bursts
    input  logic        push_i,
    input  data_t       data_i,
    input  strb_t       strb_i,
    output logic        full_o,
    output logic        idle_o,
    output logic        burst_valid_o,
    output addr_t       burst_addr_o,
    output logic  [3:0] burst_len_o,
    input  logic        burst_take_i,
    input  logic        pop_i,
    output data_t       data_o,
    output strb_t       strb_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [CountWidth-1:0] count_t;

  logic         fifo_empty;
  count_t       fifo_count;
  addr_t        addr_q;
  logic   [4:0] reserved_q;  // beats of the taken burst still to send
  logic   [4:0] to_boundary;
  logic   [4:0] burst_beats;
  logic         enough;

  eu_fifo #(
      .Width(DataWidth + StrbWidth),
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(start_i),
      .push_i (push_i),
      .data_i ({data_i, strb_i}),
      .full_o (full_o),
      .pop_i  (pop_i),
      .data_o ({data_o, strb_o}),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // BURST OFFER
  assign to_boundary   = 5'd16 - 5'(addr_q[7:4]);
  assign enough        = 5'(fifo_count) >= to_boundary;
  assign burst_beats   = enough ? to_boundary : 5'(fifo_count);

  assign burst_valid_o = (reserved_q == '0) && !fifo_empty && (enough || flush_i);
  assign burst_addr_o  = addr_q;
  assign burst_len_o   = 4'(burst_beats - 5'd1);
  assign idle_o        = fifo_empty && (reserved_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q     <= '0;
      reserved_q <= '0;
    end else if (start_i) begin
      addr_q     <= {base_i[AddrWidth-1:4], 4'd0};
      reserved_q <= '0;
    end else if (burst_take_i) begin
      addr_q     <= addr_q + (addr_t'(burst_beats) << 4);
      reserved_q <= burst_beats;
    end else if (pop_i) begin
      reserved_q <= reserved_q - 5'd1;
    end
  end

  // ASSERTIONS
  take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !burst_take_i || burst_valid_o)
  else $error("eu_dma_wbuf burst taken that was not offered");
  pop_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pop_i || (reserved_q != '0 && !fifo_empty))
  else $error("eu_dma_wbuf beat popped outside a taken burst");
  push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_i || !full_o)
  else $error("eu_dma_wbuf push into a full buffer");
  start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || idle_o)
  else $error("eu_dma_wbuf restarted with data buffered");

endmodule
