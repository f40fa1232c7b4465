// Checks on the receiver's host ports and on ring writes into claimed frames.
module eu_rx_checks
  import eu_pkg::*;
#(
    parameter type apb_req_t = eu_apb_req_t,
    parameter type apb_rsp_t = eu_apb_rsp_t,
    parameter type axi_req_t = eu_axi_req_t,
    parameter type axi_rsp_t = eu_axi_rsp_t,
    parameter type mem_req_t = eu_mem_req_t,
    parameter type mem_rsp_t = eu_mem_rsp_t
) (
    input logic         clk_i,
    input logic         rst_ni,
    input apb_req_t     apb_req_i,
    input apb_rsp_t     apb_rsp_i,
    input axi_req_t     axi_req_i,
    input axi_rsp_t     axi_rsp_i,
    input eu_mode_t     mode_i,
    input logic         bb_valid_i,
    input eu_bb_frame_t bb_frame_i,
    input mem_req_t     ring_req_i,
    input mem_rsp_t     ring_rsp_i,
    input logic         protect_valid_i,
    input frame_idx_t   protect_ptr_i
);

  localparam int unsigned BurstIdxWidth = FrameIdxWidth - 3;

  logic                     ring_aw_fire;
  logic [BurstIdxWidth-1:0] newest_burst_q;
  logic [BurstIdxWidth-1:0] ring_slot_mask;
  logic [BurstIdxWidth-1:0] ring_aw_slot;
  logic [BurstIdxWidth-1:0] ring_aw_burst;
  logic [  FrameIdxWidth:0] ring_aw_end;
  logic [  FrameIdxWidth:0] protect_end;

  // RING BURST OF A WRITE
  // A ring write names only its slot, so its burst index is recovered as the
  // newest burst seen with that slot; the writer never holds a ring's worth.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_burst_q <= '0;
    end else if (bb_valid_i) begin
      newest_burst_q <= bb_frame_i.index[FrameIdxWidth-1:3];
    end
  end

  assign ring_aw_fire = ring_req_i.aw_valid && ring_rsp_i.aw_ready;
  assign ring_slot_mask = BurstIdxWidth'((64'd1 << mode_i.ring_log2) >> 3) - 1'b1;
  assign ring_aw_slot = BurstIdxWidth'(addr_t'(ring_req_i.aw_addr - mode_i.ring_base) >> 8)
                        & ring_slot_mask;
  assign ring_aw_burst = newest_burst_q - ((newest_burst_q - ring_aw_slot) & ring_slot_mask);
  assign ring_aw_end = {1'b0, ring_aw_burst, 3'd0} + (FrameIdxWidth + 1)'(8);
  assign protect_end = {1'b0, protect_ptr_i} + (FrameIdxWidth + 1)'(64'd1 << mode_i.ring_log2);

  // ASSERTIONS
  // Nothing is accepted or issued at a port while the core is in reset.
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_i.pready)
  else $error("%m: APB transfer completed in reset");
  assert property (@(posedge clk_i)
    !rst_ni |-> !axi_req_i.aw_valid && !axi_req_i.w_valid && !axi_req_i.ar_valid)
  else $error("%m: AXI request issued in reset");
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_i.b_ready && !axi_req_i.r_ready)
  else $error("%m: AXI response accepted in reset");

  // AXI payload held until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ))
  else $error("%m: AW changed before it was accepted");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.w_valid && !axi_rsp_i.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ))
  else $error("%m: W changed before it was accepted");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ))
  else $error("%m: AR changed before it was accepted");

  // APB completion only in an access phase
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_i.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("%m: PREADY outside an access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_i.pslverr |-> apb_rsp_i.pready)
  else $error("%m: PSLVERR without PREADY");

  // No ring write over a claimed frame
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_aw_fire && protect_valid_i |-> ring_aw_end <= protect_end)
  else $error("%m: ring burst %0d overwrites a claimed frame", ring_aw_burst);

endmodule
