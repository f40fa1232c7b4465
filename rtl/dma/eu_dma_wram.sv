// Write buffer of the DMA output streams, one RAM with a region per stream.
module eu_dma_wram
  import eu_pkg::*;
#(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned Depth      = 16  // beats per stream, one full burst
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  addr_t [NumStreams-1:0]      base_i,
    input  logic                        flush_i,
    // producers
    input  logic  [NumStreams-1:0]      push_i,
    input  data_t [NumStreams-1:0]      data_i,
    input  strb_t [NumStreams-1:0]      strb_i,
    output logic  [NumStreams-1:0]      full_o,
    output logic  [NumStreams-1:0]      idle_o,
    // bursts
    output logic  [NumStreams-1:0]      burst_valid_o,
    output addr_t [NumStreams-1:0]      burst_addr_o,
    output logic  [NumStreams-1:0][3:0] burst_len_o,
    input  logic  [NumStreams-1:0]      burst_take_i,
    // reads, at most one a cycle, answered in the next cycle
    input  logic  [NumStreams-1:0]      pop_i,
    output data_t                       rdata_o,
    output strb_t                       rstrb_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned StreamWidth = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned AddrBits = StreamWidth + PtrWidth;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [StreamWidth-1:0] stream_t;

  logic  [NumStreams-1:0] write_req;
  logic  [NumStreams-1:0] write_grant;
  ptr_t  [NumStreams-1:0] write_ptr;
  data_t [NumStreams-1:0] write_data;
  ptr_t  [NumStreams-1:0] read_ptr;
  strb_t [NumStreams-1:0] read_strb;

  // STREAM REGIONS
  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    eu_dma_wbuf #(
        .Depth(Depth)
    ) u_wbuf (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (start_i),
        .base_i       (base_i[s]),
        .flush_i      (flush_i),
        .push_i       (push_i[s]),
        .data_i       (data_i[s]),
        .strb_i       (strb_i[s]),
        .full_o       (full_o[s]),
        .idle_o       (idle_o[s]),
        .write_req_o  (write_req[s]),
        .write_grant_i(write_grant[s]),
        .write_ptr_o  (write_ptr[s]),
        .write_data_o (write_data[s]),
        .burst_valid_o(burst_valid_o[s]),
        .burst_addr_o (burst_addr_o[s]),
        .burst_len_o  (burst_len_o[s]),
        .burst_take_i (burst_take_i[s]),
        .pop_i        (pop_i[s]),
        .read_ptr_o   (read_ptr[s]),
        .read_strb_o  (read_strb[s])
    );
  end

  // WRITE ARBITER
  // Round robin over the staged words, one RAM write a cycle. The streams together never offer
  // more than the one beat a cycle that the W channel can carry.
  stream_t write_stream;

  eu_rr_arb #(
      .N(NumStreams)
  ) u_write_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (write_req),
      .gnt_o    (write_grant),
      .advance_i(1'b1)
  );

  always_comb begin
    write_stream = '0;
    for (int s = 0; s < NumStreams; s++) begin
      if (write_grant[s]) write_stream = stream_t'(s);
    end
  end

  // READ SELECT
  stream_t read_stream;
  strb_t   rstrb_q;

  always_comb begin
    read_stream = '0;
    for (int s = 0; s < NumStreams; s++) begin
      if (pop_i[s]) read_stream = stream_t'(s);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_i != '0) begin
      rstrb_q <= read_strb[read_stream];
    end
  end

  assign rstrb_o = rstrb_q;

  // RAM
  eu_ram_1r1w #(
      .Depth(NumStreams * Depth),
      .Width(DataWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write_grant != '0),
      .waddr_i(AddrBits'({write_stream, write_ptr[write_stream]})),
      .wdata_i(write_data[write_stream]),
      .re_i   (pop_i != '0),
      .raddr_i(AddrBits'({read_stream, read_ptr[read_stream]})),
      .rdata_o(rdata_o)
  );

  // ASSERTIONS
  pop_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_i & (pop_i - 1'b1)) == '0)
  else $error("eu_dma_wram more than one read in a cycle");

endmodule
