// Control of one DMA output stream in its region of the shared write buffer.
module eu_dma_wbuf
  import eu_pkg::*;
#(
    parameter  int unsigned Depth    = 16,  // one full burst
    localparam int unsigned PtrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,        // new job, load the base address
    input  addr_t                base_i,
    input  logic                 flush_i,        // job ended, offer partial bursts
    // producer
    input  logic                 push_i,
    input  data_t                data_i,
    input  strb_t                strb_i,
    output logic                 full_o,
    output logic                 idle_o,
    // write port of the shared RAM
    output logic                 write_req_o,
    input  logic                 write_grant_i,
    output logic  [PtrWidth-1:0] write_ptr_o,
    output data_t                write_data_o,
    // burst offer
    output logic                 burst_valid_o,
    output addr_t                burst_addr_o,
    output logic  [         3:0] burst_len_o,
    input  logic                 burst_take_i,
    // read of the oldest word
    input  logic                 pop_i,
    output logic  [PtrWidth-1:0] read_ptr_o,
    output strb_t                read_strb_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // STAGE
  // Every word waits one cycle or more in a stage register for the shared write port, so a
  // producer sees the arbiter's grant only in its full flag.
  logic  stage_valid_q;
  data_t stage_data_q;
  strb_t stage_strb_q;
  logic  write;
  logic  accept;

  assign write        = write_grant_i;
  assign full_o       = stage_valid_q && !write;
  assign accept       = push_i && !full_o;
  assign write_data_o = stage_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (start_i) begin
      stage_valid_q <= 1'b0;
    end else if (accept) begin
      stage_valid_q <= 1'b1;
    end else if (write) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage_data_q <= data_i;
      stage_strb_q <= strb_i;
    end
  end

  // REGION POINTERS
  // Only the newest word of a stream can have partial strobes, so the region keeps the strobes of
  // that word alone and every older word reads with all strobes set.
  count_t count_q;  // words in the RAM
  ptr_t   write_ptr_q;
  ptr_t   read_ptr_q;
  strb_t  tail_strb_q;

  assign write_req_o = stage_valid_q && (count_q != count_t'(Depth));
  assign write_ptr_o = write_ptr_q;
  assign read_ptr_o  = read_ptr_q;
  assign read_strb_o = (count_q == count_t'(1)) ? tail_strb_q : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      tail_strb_q <= '1;
    end else if (start_i) begin
      count_q     <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      tail_strb_q <= '1;
    end else begin
      if (write) begin
        write_ptr_q <= next_ptr(write_ptr_q);
        tail_strb_q <= stage_strb_q;
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (write && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !write) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // BURST OFFER
  addr_t       addr_q;
  logic  [4:0] reserved_q;  // beats of the taken burst still to read
  logic  [4:0] to_boundary;
  logic  [4:0] burst_beats;
  logic        enough;

  assign to_boundary   = 5'd16 - 5'(addr_q[7:4]);
  assign enough        = 5'(count_q) >= to_boundary;
  assign burst_beats   = enough ? to_boundary : 5'(count_q);

  assign burst_valid_o = (reserved_q == '0) && (count_q != '0) && (enough || flush_i);
  assign burst_addr_o  = addr_q;
  assign burst_len_o   = 4'(burst_beats - 5'd1);
  assign idle_o        = (count_q == '0) && (reserved_q == '0) && !stage_valid_q;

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
      !pop_i || (reserved_q != '0 && count_q != '0))
  else $error("eu_dma_wbuf beat popped outside a taken burst");
  push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_i || !full_o)
  else $error("eu_dma_wbuf push into a full buffer");
  grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_grant_i || write_req_o)
  else $error("eu_dma_wbuf write granted without a request");
  partial_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write || count_q == '0 || tail_strb_q == '1)
  else $error("eu_dma_wbuf word written behind a word with partial strobes");
  start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || idle_o)
  else $error("eu_dma_wbuf restarted with data buffered");

endmodule
