// Protection of claimed ring frames by eu_ring_wr, checked on every AW it shows.
module eu_ring_wr_props
  import eu_pkg::*;
#(
    parameter int unsigned Slots = 8
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input addr_t                          ring_base_i,
    input logic       [              4:0] ring_log2_i,
    input logic                           protect_valid_i,
    input frame_idx_t                     protect_ptr_i,
    input logic                           aw_valid_i,
    input logic                           aw_pending_i,     // the writer's burst waits for its AW
    input logic                           aw_ready_i,
    input addr_t                          aw_addr_i,
    input logic       [FrameIdxWidth-4:0] aw_burst_i,       // first frame / 8 of the AW's burst
    // protection check and issue queue of the writer
    input logic                           compare_i,        // a burst is compared with the limit
    input logic                           decide_i,         // the result is applied
    input frame_idx_t                     limit_q_i,
    input logic                           limit_valid_q_i,
    input logic                           refused_q_i,
    input addr_t                          burst_addr_q_i,   // address queued with the result
    input logic       [FrameIdxWidth-4:0] compare_burst_i,  // first frame / 8 of the compared burst
    input logic                           push_i,           // it passed and is queued
    input logic                           pop_i             // the oldest queued burst is fed
);

  localparam int unsigned LimitWidth = FrameIdxWidth + 1;
  localparam int unsigned PtrWidth = $clog2(Slots);

  typedef logic [FrameIdxWidth-4:0] burst_t;

  // DECISIONS IN ISSUE ORDER
  // A copy of the writer's issue queue holds each queued burst with a flag that stays set while
  // the claim it was compared under is held. The flags bind the early check only; the AW
  // properties below hold for every burst.
  burst_t                      compare_burst_q;
  logic                        compare_claimed_q;
  burst_t                      queue_burst_q                                            [Slots];
  logic       [     Slots-1:0] queue_claimed_q;
  logic       [  PtrWidth-1:0] queue_head_q;
  logic       [  PtrWidth-1:0] queue_tail_q;
  burst_t                      feed_burst_q;  // burst of the next AW
  logic                        feed_claimed_q;
  logic                        aw_fire;
  logic       [LimitWidth-1:0] limit;
  logic                        protect_valid_q;
  frame_idx_t                  protect_ptr_q;
  logic       [     Slots-1:0] queue_ok;
  logic       [LimitWidth-1:0] aw_last;
  addr_t                       aw_expected;
  addr_t                       compare_expected;
  frame_idx_t                  ring_mask;
  logic                        aw_held_q;  // AW shown and not taken in the cycle before
  addr_t                       aw_addr_q;
  logic                        aw_caught;
  logic                        aw_caught_q;

  assign aw_fire = aw_valid_i && aw_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_burst_q   <= '0;
      compare_claimed_q <= 1'b0;
      queue_claimed_q   <= '0;
      queue_head_q      <= '0;
      queue_tail_q      <= '0;
      feed_burst_q      <= '0;
      feed_claimed_q    <= 1'b0;
      protect_valid_q   <= 1'b0;
      protect_ptr_q     <= '0;
      aw_held_q         <= 1'b0;
      aw_addr_q         <= '0;
      aw_caught_q       <= 1'b0;
    end else begin
      aw_held_q <= aw_valid_i && !aw_ready_i;
      aw_addr_q <= aw_addr_i;
      aw_caught_q <= aw_caught && protect_valid_i;
      protect_valid_q <= protect_valid_i;
      protect_ptr_q <= protect_ptr_i;
      if (compare_i) begin
        compare_burst_q   <= compare_burst_i;
        compare_claimed_q <= protect_valid_i;
      end else begin
        compare_claimed_q <= compare_claimed_q && protect_valid_i;
      end

      queue_claimed_q <= protect_valid_i ? queue_claimed_q : '0;
      if (push_i) begin
        queue_burst_q[queue_tail_q]   <= compare_burst_q;
        queue_claimed_q[queue_tail_q] <= compare_claimed_q && protect_valid_i;
        queue_tail_q                  <= queue_tail_q + 1'b1;
      end

      if (pop_i) begin
        feed_burst_q   <= queue_burst_q[queue_head_q];
        feed_claimed_q <= queue_claimed_q[queue_head_q] && protect_valid_i;
        queue_head_q   <= queue_head_q + 1'b1;
      end else begin
        feed_claimed_q <= feed_claimed_q && protect_valid_i;
      end
    end
  end

  // An AW shown before the current claim appeared must stay up until taken, so the claim cannot
  // bind it. The writer reports such a burst lost instead. The writer's AW comes from a flop
  // loaded on the claim of the cycle before, so an AW first shown in the first cycle of a claim
  // is caught in the same way.
  assign aw_caught = aw_held_q ? (!protect_valid_q || aw_caught_q) : (aw_valid_i && !protect_valid_q);

  // BURST LIMITS
  assign ring_mask = (frame_idx_t'(1) << ring_log2_i) - frame_idx_t'(1);
  assign limit = {1'b0, protect_ptr_i} + (LimitWidth'(1) << ring_log2_i);
  assign aw_last = {1'b0, aw_burst_i, 3'd7};
  assign aw_expected = ring_base_i + addr_t'(({feed_burst_q, 3'd0} & ring_mask) << 5);
  assign compare_expected = ring_base_i + addr_t'(({compare_burst_q, 3'd0} & ring_mask) << 5);

  // STEPS OF THE ARGUMENT
  // A decided burst keeps its distance to the limit while the claim is held, because the
  // pointer only grows. These steps hold on every cycle and make the AW property inductive.
  function automatic logic below(input burst_t burst, input logic [LimitWidth-1:0] bound);
    return {1'b0, burst, 3'd7} < bound;
  endfunction

  for (genvar e = 0; e < Slots; e++) begin : g_queue_ok
    assign queue_ok[e] = !(queue_claimed_q[e] && protect_valid_i) || below(queue_burst_q[e], limit);
  end

  // PROPERTIES
`ifdef FORMAL
  aw_below_claim :
  assert property (@(posedge clk_i)
      !rst_ni || !(aw_fire && protect_valid_i && !aw_caught) || aw_last < limit);
  aw_shown_below_claim :
  assert property (@(posedge clk_i)
      !rst_ni || !(aw_valid_i && protect_valid_i && !aw_caught) || aw_last < limit);
  aw_held :
  assert property (@(posedge clk_i) !rst_ni || !aw_held_q || (aw_valid_i && aw_addr_i == aw_addr_q));
  aw_addr_of_burst :
  assert property (@(posedge clk_i) !rst_ni || !aw_fire || aw_addr_i == aw_expected);
  aw_burst_of_queue :
  assert property (@(posedge clk_i) !rst_ni || !aw_fire || aw_burst_i == feed_burst_q);
  step_limit_taken :
  assert property (@(posedge clk_i) !rst_ni || !compare_i
      || (limit_valid_q_i == protect_valid_q
          && limit_q_i == protect_ptr_q + (frame_idx_t'(1) << ring_log2_i)));
  step_limit_held :
  assert property (@(posedge clk_i) !rst_ni || !(decide_i && compare_claimed_q && protect_valid_i)
      || (limit_valid_q_i && {1'b0, limit_q_i} <= limit));
  step_decision :
  assert property (@(posedge clk_i) !rst_ni || !decide_i
      || refused_q_i == (limit_valid_q_i && !below(
      compare_burst_q, {1'b0, limit_q_i}
  )));
  step_queue :
  assert property (@(posedge clk_i) !rst_ni || queue_ok == '1);
  step_queued_address :
  assert property (@(posedge clk_i) !rst_ni || !decide_i || burst_addr_q_i == compare_expected);
  step_feed :
  assert property (@(posedge clk_i) !rst_ni || !(feed_claimed_q && protect_valid_i) || below(
      feed_burst_q, limit
  ));
  step_aw_pending :
  assert property (@(posedge clk_i) !rst_ni || !aw_valid_i || aw_pending_i);
`else
  aw_below_claim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire && protect_valid_i && !aw_caught |-> aw_last < limit)
  else
    $error(
        "eu_ring_wr burst of frames %0d to %0d issued past the claim limit %0d",
        aw_last - 7,
        aw_last,
        limit
    );
  aw_shown_below_claim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_i && protect_valid_i && !aw_caught |-> aw_last < limit)
  else
    $error(
        "eu_ring_wr AW of frames %0d to %0d shown past the claim limit %0d",
        aw_last - 7,
        aw_last,
        limit
    );
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_held_q |-> aw_valid_i && aw_addr_i == aw_addr_q)
  else $error("eu_ring_wr AW withdrawn or changed before it was taken");
  aw_burst_of_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> aw_burst_i == feed_burst_q)
  else $error("eu_ring_wr AW of burst %0d, the queue holds %0d", aw_burst_i, feed_burst_q);
  aw_addr_of_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> aw_addr_i == aw_expected)
  else
    $error("eu_ring_wr AW at %h for burst %0d, expected %h", aw_addr_i, feed_burst_q, aw_expected);
  step_limit_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compare_i |-> limit_valid_q_i == protect_valid_q
                    && limit_q_i == protect_ptr_q + (frame_idx_t'(1) << ring_log2_i))
  else $error("eu_ring_wr limit not taken from the pointer of the cycle before");
  step_limit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i && compare_claimed_q && protect_valid_i
      |-> limit_valid_q_i && {1'b0, limit_q_i} <= limit)
  else $error("eu_ring_wr burst decided on a limit above the held claim's");
  step_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i |-> refused_q_i == (limit_valid_q_i && !below(
      compare_burst_q, {1'b0, limit_q_i}
  )))
  else
    $error(
        "eu_ring_wr burst %0d refused %0b against limit %0d",
        compare_burst_q,
        refused_q_i,
        limit_q_i
    );
  step_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok == '1)
  else $error("eu_ring_wr queued burst past the held claim, entries %b", ~queue_ok);
  step_queued_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i |-> burst_addr_q_i == compare_expected)
  else
    $error(
        "eu_ring_wr burst %0d queued at %h, expected %h",
        compare_burst_q,
        burst_addr_q_i,
        compare_expected
    );
  step_feed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      feed_claimed_q && protect_valid_i |-> below(
      feed_burst_q, limit
  ))
  else $error("eu_ring_wr burst %0d fed past the held claim", feed_burst_q);
  step_aw_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_i |-> aw_pending_i)
  else $error("eu_ring_wr AW shown for no waiting burst");
`endif

endmodule
