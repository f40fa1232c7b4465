// Dual-clock FIFO with Gray-coded pointers.
module eu_async_fifo #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 8,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    // write side
    input  logic             wclk_i,
    input  logic             wrst_ni,
    input  logic             push_i,
    input  logic [Width-1:0] data_i,
    output logic             full_o,
    // read side
    input  logic             rclk_i,
    input  logic             rrst_ni,
    input  logic             pop_i,
    output logic [Width-1:0] data_o,
    output logic             empty_o,
    output logic             rrst_no   // read side's reset, on rclk_i edges
);

  typedef logic [AddrWidth:0] ptr_t;

  function automatic ptr_t bin2gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // RESET CROSSING
  // Either reset clears both sides, and each side leaves reset only once
  // both resets are released, so the two pointers always restart together.
  // A write reset of any length is caught by one flop and taken into rclk_i
  // by two more, so the read flops and the logic behind empty_o and data_o
  // change only on rclk_i edges. The write pointer crosses in one flop more
  // than that reset, so the read side is in reset before the pointer's jump
  // to zero can reach it.
  localparam int unsigned ResetStages = 2;
  localparam int unsigned WritePtrStages = ResetStages + 1;

  logic both_rst_n;
  logic wrst_n;
  logic rrst_caught_n;
  logic rrst_n;

  assign both_rst_n = wrst_ni && rrst_ni;

  eu_rst_sync u_rst_sync_write (
      .clk_i (wclk_i),
      .rst_ni(both_rst_n),
      .rst_no(wrst_n)
  );

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync_catch (
      .clk_i (rclk_i),
      .rst_ni(both_rst_n),
      .rst_no(rrst_caught_n)
  );

  eu_sync #(
      .Stages(ResetStages)
  ) u_rst_sync_read (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (rrst_caught_n),
      .q_o   (rrst_n)
  );

  assign rrst_no = rrst_n;

  // POINTERS
  ptr_t             wbin_q;
  ptr_t             wgray_q;
  ptr_t             rbin_q;
  ptr_t             rgray_q;
  ptr_t             wgray_sync;  // write pointer seen by the read side
  ptr_t             rgray_sync;  // read pointer seen by the write side
  logic             push;
  logic             pop;
  ptr_t             wbin_next;
  ptr_t             rbin_next;

  // STORAGE
  logic [Width-1:0] mem                                                [Depth];

  always_ff @(posedge wclk_i) begin
    if (push) begin
      mem[wbin_q[AddrWidth-1:0]] <= data_i;
    end
  end

  assign data_o = mem[rbin_q[AddrWidth-1:0]];

  // WRITE SIDE
  ptr_t rgray_full;  // read pointer one lap behind

  assign rgray_full = {~rgray_sync[AddrWidth:AddrWidth-1], rgray_sync[AddrWidth-2:0]};
  assign full_o     = !wrst_n || (wgray_q == rgray_full);
  assign push       = push_i && !full_o;
  assign wbin_next  = wbin_q + ptr_t'(push);

  always_ff @(posedge wclk_i or negedge wrst_n) begin
    if (!wrst_n) begin
      wbin_q  <= '0;
      wgray_q <= '0;
    end else begin
      wbin_q  <= wbin_next;
      wgray_q <= bin2gray(wbin_next);
    end
  end

  // READ SIDE
  assign empty_o   = !rrst_n || (rgray_q == wgray_sync);
  assign pop       = pop_i && !empty_o;
  assign rbin_next = rbin_q + ptr_t'(pop);

  always_ff @(posedge rclk_i or negedge rrst_n) begin
    if (!rrst_n) begin
      rbin_q  <= '0;
      rgray_q <= '0;
    end else begin
      rbin_q  <= rbin_next;
      rgray_q <= bin2gray(rbin_next);
    end
  end

  // POINTER SYNCHRONIZERS
  for (genvar i = 0; i <= AddrWidth; i++) begin : g_sync
    eu_sync #(
        .Stages(WritePtrStages)
    ) u_wptr_sync (
        .clk_i (rclk_i),
        .rst_ni(rrst_n),
        .d_i   (wgray_q[i]),
        .q_o   (wgray_sync[i])
    );

    eu_sync u_rptr_sync (
        .clk_i (wclk_i),
        .rst_ni(wrst_n),
        .d_i   (rgray_q[i]),
        .q_o   (rgray_sync[i])
    );
  end

  // ASSERTIONS
  initial begin
    assert (Depth >= 4 && (1 << AddrWidth) == Depth)
    else $error("eu_async_fifo depth must be a power of two of at least 4");
    assert (Depth * Width <= 4096)
    else $error("eu_async_fifo holds its words in flops and is limited to 4096 bits");
  end

  no_push_full :
  assert property (@(posedge wclk_i) disable iff (!wrst_n || !both_rst_n) !(push_i && full_o))
  else $error("eu_async_fifo push while full");
  no_pop_empty :
  assert property (@(posedge rclk_i) disable iff (!rrst_n || !rrst_ni) !(pop_i && empty_o))
  else $error("eu_async_fifo pop while empty");
  write_gray_step :
  assert property (@(posedge wclk_i) disable iff (!wrst_n || !both_rst_n) ((wgray_q ^ $past(
      wgray_q
  )) & ((wgray_q ^ $past(
      wgray_q
  )) - 1'b1)) == '0)
  else $error("eu_async_fifo write pointer moved more than one Gray step");
  read_gray_step :
  assert property (@(posedge rclk_i) disable iff (!rrst_n || !rrst_ni) ((rgray_q ^ $past(
      rgray_q
  )) & ((rgray_q ^ $past(
      rgray_q
  )) - 1'b1)) == '0)
  else $error("eu_async_fifo read pointer moved more than one Gray step");

endmodule
