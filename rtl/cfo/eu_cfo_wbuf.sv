// Two first-word fall-through beat queues of the CFO writer in one register-file RAM.
module eu_cfo_wbuf #(
    parameter  int unsigned Width      = 128,
    parameter  int unsigned Depth      = 32,                 // RAM words of each queue
    localparam int unsigned Queues     = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 3),
    localparam int unsigned PtrWidth   = $clog2(Depth)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    input  logic [Queues-1:0]                 push_i,   // at most one a cycle
    input  logic [ Width-1:0]                 data_i,
    input  logic [Queues-1:0]                 pop_i,
    input  logic                              prio_i,   // queue served first by the read port
    output logic [Queues-1:0][     Width-1:0] data_o,
    output logic [Queues-1:0]                 empty_o,
    output logic [Queues-1:0][CountWidth-1:0] count_o
);

  localparam int unsigned AddrWidth = PtrWidth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  // A queue keeps its head in a two-word output stage, refilled from its own half of the RAM.
  // Only the queue named by prio_i may take the read port whenever it needs it, because a burst
  // that is streaming must find a word in its stage in every cycle.
  ptr_t [Queues-1:0]             wr_ptr_q;
  ptr_t [Queues-1:0]             rd_ptr_q;
  logic [Queues-1:0][PtrWidth:0] ram_count_q;
  logic [Queues-1:0][       1:0] out_count_q;
  logic [Queues-1:0]             out_head_q;
  logic [Queues-1:0]             inflight_q;
  logic [Queues-1:0]             want;
  logic [Queues-1:0]             read;
  logic [Queues-1:0]             pop;
  logic [ Width-1:0]             ram_rdata;
  logic                          read_queue;
  logic                          write_queue;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  for (genvar queue = 0; queue < Queues; queue++) begin : g_want
    logic [2:0] after_pop;

    assign pop[queue] = pop_i[queue] && !empty_o[queue];
    assign after_pop = 3'(out_count_q[queue]) + 3'(inflight_q[queue]) - 3'(pop[queue]);
    assign want[queue] = (ram_count_q[queue] != '0) && (after_pop < 3'd2);
    assign empty_o[queue] = (out_count_q[queue] == '0);
    assign count_o[queue]   = CountWidth'(ram_count_q[queue]) + CountWidth'(out_count_q[queue])
                              + CountWidth'(inflight_q[queue]);
  end

  // READ PORT
  always_comb begin
    read = '0;
    if (want[prio_i]) begin
      read[prio_i] = 1'b1;
    end else if (want[!prio_i]) begin
      read[!prio_i] = 1'b1;
    end
  end

  assign read_queue  = read[1];
  assign write_queue = push_i[1];

  eu_ram_1r1w #(
      .Depth(Queues * Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (|push_i),
      .waddr_i({write_queue, wr_ptr_q[write_queue]}),
      .wdata_i(data_i),
      .re_i   (|read),
      .raddr_i(AddrWidth'({read_queue, rd_ptr_q[read_queue]})),
      .rdata_o(ram_rdata)
  );

  // POINTERS AND OUTPUT STAGES
  for (genvar queue = 0; queue < Queues; queue++) begin : g_queue
    logic             first_slot;
    logic [Width-1:0] out_data_q [2];

    assign first_slot = out_head_q[queue] ^ out_count_q[queue][0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q[queue]    <= '0;
        rd_ptr_q[queue]    <= '0;
        ram_count_q[queue] <= '0;
        inflight_q[queue]  <= 1'b0;
        out_count_q[queue] <= '0;
        out_head_q[queue]  <= 1'b0;
      end else if (flush_i) begin
        wr_ptr_q[queue]    <= '0;
        rd_ptr_q[queue]    <= '0;
        ram_count_q[queue] <= '0;
        inflight_q[queue]  <= 1'b0;
        out_count_q[queue] <= '0;
        out_head_q[queue]  <= 1'b0;
      end else begin
        if (push_i[queue]) begin
          wr_ptr_q[queue] <= next_ptr(wr_ptr_q[queue]);
        end
        if (read[queue]) begin
          rd_ptr_q[queue] <= next_ptr(rd_ptr_q[queue]);
        end
        ram_count_q[queue] <= ram_count_q[queue] + (PtrWidth + 1)'(push_i[queue])
                              - (PtrWidth + 1)'(read[queue]);
        inflight_q[queue] <= read[queue];
        out_count_q[queue] <= out_count_q[queue] + 2'(inflight_q[queue]) - 2'(pop[queue]);
        if (pop[queue]) begin
          out_head_q[queue] <= !out_head_q[queue];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (inflight_q[queue]) begin
        out_data_q[first_slot] <= ram_rdata;
      end
    end

    assign data_o[queue] = out_data_q[out_head_q[queue]];
  end

  // ASSERTIONS
  a_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&push_i))
  else $error("eu_cfo_wbuf: both queues pushed in one cycle");

  for (genvar queue = 0; queue < Queues; queue++) begin : g_check
    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(push_i[queue] && 32'(ram_count_q[queue]) >= Depth))
    else $error("eu_cfo_wbuf: queue %0d pushed while its RAM half is full", queue);

    a_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i[queue] && empty_o[queue]))
    else $error("eu_cfo_wbuf: queue %0d popped while empty", queue);
  end

endmodule
