// Synchronous first-word fall-through FIFO.
module eu_fifo #(
    parameter  int unsigned Width      = 32,
    parameter  int unsigned Depth      = 4,
    parameter  bit          UseRam     = (Depth * Width > 4096),
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic [     Width-1:0] data_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] count_q;

  assign push    = push_i && !full_o;
  assign pop     = pop_i && !empty_o;
  assign full_o  = (count_q == CountWidth'(Depth));
  assign count_o = count_q;

  // OCCUPANCY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + 1'b1;
    end else if (pop && !push) begin
      count_q <= count_q - 1'b1;
    end
  end

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  if (!UseRam) begin : g_flops
    logic [Width-1:0]    mem[Depth];
    logic [PtrWidth-1:0] wr_ptr_q;
    logic [PtrWidth-1:0] rd_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else if (flush_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (pop) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem[wr_ptr_q] <= data_i;
      end
    end

    assign data_o  = mem[rd_ptr_q];
    assign empty_o = (count_q == '0);

  end else begin : g_ram
    // Words wait in the RAM behind a two-entry output stage that keeps the
    // head visible. A push bypasses the RAM while the RAM is empty and the
    // stage has room, even beside a returning read, so a word is visible in
    // the cycle after its push and the stage never runs dry ahead of the RAM.
    logic [  PtrWidth-1:0] wr_ptr_q;
    logic [  PtrWidth-1:0] rd_ptr_q;
    logic [CountWidth-1:0] ram_count_q;  // words in the RAM not yet read
    logic                  inflight_q;  // RAM read returning this cycle
    logic [           1:0] out_count_q;
    logic                  out_head_q;
    logic [     Width-1:0] ram_rdata;
    logic                  bypass;
    logic                  ram_write;
    logic                  ram_read;
    logic                  first_slot;
    logic [           2:0] out_after_pop;


    assign out_after_pop = 3'(out_count_q) + 3'(inflight_q) - 3'(pop);
    assign bypass    = push && (ram_count_q == '0) && (out_after_pop < 3'd2);
    assign ram_write = push && !bypass;
    assign ram_read  = (ram_count_q != '0) && (out_after_pop < 3'd2);
    assign first_slot = out_head_q ^ out_count_q[0];

    eu_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_write),
        .waddr_i(wr_ptr_q),
        .wdata_i(data_i),
        .re_i   (ram_read),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata)
    );

    // RAM SIDE
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q    <= '0;
        rd_ptr_q    <= '0;
        ram_count_q <= '0;
        inflight_q  <= 1'b0;
      end else if (flush_i) begin
        wr_ptr_q    <= '0;
        rd_ptr_q    <= '0;
        ram_count_q <= '0;
        inflight_q  <= 1'b0;
      end else begin
        if (ram_write) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (ram_read) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
        if (ram_write && !ram_read) begin
          ram_count_q <= ram_count_q + 1'b1;
        end else if (ram_read && !ram_write) begin
          ram_count_q <= ram_count_q - 1'b1;
        end
        inflight_q <= ram_read;
      end
    end

    // OUTPUT STAGE
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_count_q <= '0;
        out_head_q  <= 1'b0;
      end else if (flush_i) begin
        out_count_q <= '0;
        out_head_q  <= 1'b0;
      end else begin
        out_count_q <= out_count_q + 2'(inflight_q) + 2'(bypass) - 2'(pop);
        if (pop) begin
          out_head_q <= !out_head_q;
        end
      end
    end

    logic [Width-1:0] out_data_q[2];

    always_ff @(posedge clk_i) begin
      if (inflight_q) begin
        out_data_q[first_slot] <= ram_rdata;
      end
      if (bypass) begin
        out_data_q[first_slot^inflight_q] <= data_i;
      end
    end

    assign data_o  = out_data_q[out_head_q];
    assign empty_o = (out_count_q == '0);

    // Data sits in the RAM only while the output stage is full or filling.
    ram_feeds_output :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ram_count_q == '0 || out_count_q != '0)
    else $error("eu_fifo head hidden in the RAM");
  end

  // ASSERTIONS
  no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && full_o))
  else $error("eu_fifo push while full");
  no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && empty_o))
  else $error("eu_fifo pop while empty");
  empty_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o == (count_q == '0))
  else $error("eu_fifo empty flag disagrees with the count");
  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth)
  else $error("eu_fifo count past its depth");

endmodule
