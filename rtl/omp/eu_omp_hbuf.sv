// Frequency response buffer of the writer, a first-word fall-through FIFO on a one-port RAM.
module eu_omp_hbuf #(
    parameter  int unsigned Width      = 256,
    parameter  int unsigned Depth      = 16,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth   = $clog2(Depth)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic [     Width-1:0] data_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  // PORT SHARING
  // Pushes come at least two cycles apart and a W stream pops at most every
  // other cycle. A write takes the port, and a read that meets it waits one
  // cycle, which the two-entry output stage covers, so the W beats of a burst
  // stay back to back.
  logic [  PtrWidth-1:0] wr_ptr_q;
  logic [  PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] ram_count_q;  // words in the RAM not yet read
  logic                  inflight_q;  // RAM read returning this cycle
  logic [           1:0] out_count_q;
  logic                  out_head_q;
  logic [     Width-1:0] ram_rdata;
  logic                  push;
  logic                  pop;
  logic                  bypass;
  logic                  ram_write;
  logic                  ram_read;
  logic                  first_slot;
  logic [           2:0] out_after_pop;

  assign push          = push_i && !full_o;
  assign pop           = pop_i && !empty_o;
  assign full_o        = (count_q == CountWidth'(Depth));
  assign count_o       = count_q;
  assign out_after_pop = 3'(out_count_q) + 3'(inflight_q) - 3'(pop);
  assign bypass        = push && (ram_count_q == '0) && (out_after_pop < 3'd2);
  assign ram_write     = push && !bypass;
  assign ram_read      = !ram_write && (ram_count_q != '0) && (out_after_pop < 3'd2);
  assign first_slot    = out_head_q ^ out_count_q[0];

  eu_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_write || ram_read),
      .we_i   (ram_write),
      .addr_i (ram_write ? wr_ptr_q : rd_ptr_q),
      .wdata_i(data_i),
      .rdata_o(ram_rdata)
  );

  // RAM SIDE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      inflight_q  <= 1'b0;
    end else begin
      count_q    <= count_q + CountWidth'(push) - CountWidth'(pop);
      inflight_q <= ram_read;
      if (ram_write) begin
        wr_ptr_q    <= wr_ptr_q + 1'b1;
        ram_count_q <= ram_count_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q    <= rd_ptr_q + 1'b1;
        ram_count_q <= ram_count_q - 1'b1;
      end
    end
  end

  // OUTPUT STAGE
  logic [Width-1:0] out_data_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
      out_head_q  <= 1'b0;
    end else begin
      out_count_q <= out_count_q + 2'(inflight_q) + 2'(bypass) - 2'(pop);
      if (pop) out_head_q <= !out_head_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inflight_q) out_data_q[first_slot] <= ram_rdata;
    if (bypass) out_data_q[first_slot^inflight_q] <= data_i;
  end

  assign data_o  = out_data_q[out_head_q];
  assign empty_o = (out_count_q == '0);

  // The pointers wrap by overflow.
  if ((Depth & (Depth - 1)) != 0) begin : g_bad_depth
    $error("eu_omp_hbuf depth %0d is not a power of two", Depth);
  end

  // ASSERTIONS
  a_push_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |=> !push_i)
  else $error("H buffer pushed in two consecutive cycles");

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && full_o))
  else $error("H buffer push while full");

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && empty_o))
  else $error("H buffer pop while empty");

  a_head_visible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_count_q == '0 || out_count_q != '0 || inflight_q)
  else $error("H buffer head hidden in the RAM");

  a_count_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q == CountWidth'(ram_count_q) + CountWidth'(inflight_q) + CountWidth'(out_count_q))
  else $error("H buffer count disagrees with its RAM and output stage");

endmodule
