// Proof harness of eu_ring_wr with a free memory port and a protection pointer that moves as
// the claims move it.
module eu_ring_wr_fv
  import eu_pkg::*;
#(
    parameter int unsigned MemOutstanding = EuCfgDefault.MemOutstanding
) (
    input logic             clk_i,
    input logic             bb_valid_i,
    input logic             protect_valid_i,
    input frame_idx_t       protect_ptr_i,
    input logic             aw_ready_i,
    input logic             w_ready_i,
    input logic             b_valid_i,
    input logic       [1:0] b_resp_i
);

  function automatic eu_cfg_t proof_cfg();
    eu_cfg_t cfg = EuCfgDefault;
    cfg.MemOutstanding = MemOutstanding;
    return cfg;
  endfunction

  localparam eu_cfg_t Cfg = proof_cfg();
  localparam int unsigned Slots = 2 ** $clog2(2 * MemOutstanding);
  localparam int unsigned OwedWidth = $clog2(Slots) + 2;

  typedef logic [OwedWidth-1:0] owed_t;

  logic         rst_ni = 1'b0;
  eu_mode_t     mode;  // free initial value, then held
  frame_idx_t   next_index;  // free first frame, then counting
  eu_bb_frame_t frame;
  eu_mem_req_t  mem_req;
  eu_mem_rsp_t  mem_rsp;
  frame_idx_t   commit_ptr;
  logic         drop;
  frame_idx_t   drop_index;
  logic         ring_error;
  logic         frame_q;
  logic         protect_valid_q;
  frame_idx_t   protect_ptr_q;
  owed_t        aw_owed_q;  // AW taken, B not yet seen
  owed_t        w_owed_q;  // last W beat sent, B not yet seen

  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  always_ff @(posedge clk_i) mode <= mode;

  always_ff @(posedge clk_i) begin
    if (bb_valid_i) next_index <= next_index + 1'b1;
  end

  always_comb begin
    frame       = '0;
    frame.index = next_index;
  end

  // MEMORY PORT
  always_comb begin
    mem_rsp          = '0;
    mem_rsp.aw_ready = aw_ready_i;
    mem_rsp.w_ready  = w_ready_i;
    mem_rsp.b_valid  = b_valid_i;
    mem_rsp.b_resp   = b_resp_i;
  end

  eu_ring_wr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mode_i         (mode),
      .bb_valid_i     (bb_valid_i),
      .bb_frame_i     (frame),
      .mem_req_o      (mem_req),
      .mem_rsp_i      (mem_rsp),
      .commit_ptr_o   (commit_ptr),
      .protect_valid_i(protect_valid_i),
      .protect_ptr_i  (protect_ptr_i),
      .drop_o         (drop),
      .drop_index_o   (drop_index),
      .error_o        (ring_error)
  );

  // The writer's protection check and issue queue are read through the hierarchy.
  eu_ring_wr_props #(
      .Slots(Slots)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_base_i    (mode.ring_base),
      .ring_log2_i    (mode.ring_log2),
      .protect_valid_i(protect_valid_i),
      .protect_ptr_i  (protect_ptr_i),
      .aw_valid_i     (mem_req.aw_valid),
      .aw_pending_i   (dut.aw_pending_q),
      .aw_ready_i     (aw_ready_i),
      .aw_addr_i      (mem_req.aw_addr),
      .aw_burst_i     (dut.feeding_burst_q),
      .compare_i      (dut.check_state_q == 2'd2),    // CheckCompare
      .decide_i       (dut.check_state_q == 2'd3),    // CheckDecide
      .limit_q_i      (dut.limit_q),
      .limit_valid_q_i(dut.limit_valid_q),
      .refused_q_i    (dut.refused_q),
      .burst_addr_q_i (dut.burst_addr_q),
      .compare_burst_i(dut.burst_q[dut.check_slot]),
      .push_i         (dut.check_push),
      .pop_i          (dut.issue_pop)
  );

  // ENVIRONMENT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q         <= 1'b0;
      protect_valid_q <= 1'b0;
      protect_ptr_q   <= '0;
      aw_owed_q       <= '0;
      w_owed_q        <= '0;
    end else begin
      frame_q <= bb_valid_i;
      protect_valid_q <= protect_valid_i;
      protect_ptr_q <= protect_ptr_i;
      aw_owed_q <= aw_owed_q + owed_t'(mem_req.aw_valid && aw_ready_i) - owed_t'(b_valid_i);
      w_owed_q <= w_owed_q + owed_t'(mem_req.w_valid && w_ready_i && mem_req.w_last)
                  - owed_t'(b_valid_i);
    end
  end

  always_comb begin
    // ring of 2^7 to 2^20 frames at a base aligned to its size, as the register rules allow
    assume (mode.ring_log2 >= 5'd7 && mode.ring_log2 <= 5'd20);
    assume ((mode.ring_base & ((addr_t'(32) << mode.ring_log2) - addr_t'(1))) == '0);
    if (!rst_ni) assume (!bb_valid_i && !protect_valid_i && !b_valid_i);
    if (rst_ni) begin
      // frames in index order, at least two cycles apart
      assume (!(bb_valid_i && frame_q));
      // the claims never move the pointer back while one is held
      if (protect_valid_i && protect_valid_q) assume (protect_ptr_i >= protect_ptr_q);
      // a B only for a burst whose AW and last W beat have gone
      if (b_valid_i) assume (aw_owed_q != '0 && w_owed_q != '0);
    end
  end

endmodule
