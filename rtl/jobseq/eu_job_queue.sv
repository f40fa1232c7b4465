// Job records in arrival order, with their status, claims and table banks.
module eu_job_queue
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               push_i,
    input  eu_job_t                            job_i,
    input  logic       [                 63:0] blk_step_i,
    input  logic                               span_low_i,          // preamble span below frame 0
    input  logic                               start_low_i,         // first block below frame 0
    input  logic                               pop_i,
    input  logic                               running_i,           // the head job has started
    input  logic                               start_i,             // the head job starts
    input  logic                               reading_ahead_i,     // head reads above the commit
    input  logic                               ring_drop_i,
    input  frame_idx_t                         ring_drop_index_i,
    input  logic                               ring_error_i,
    input  frame_idx_t                         commit_ptr_i,
    input  logic                               stop_i,              // capture stop or gap
    input  frame_idx_t                         stop_index_i,        // G of the stop
    input  logic                               held_i,              // burst held, capture off
    input  frame_idx_t                         held_end_i,          // first frame held back
    input  logic                               advance_i,
    input  frame_idx_t                         advance_claim_i,
    input  logic                               update_i,            // refined head record
    input  eu_job_t                            update_job_i,
    input  logic       [                 63:0] update_blk_step_i,
    output logic                               full_o,
    output logic                               head_valid_o,
    output eu_job_t                            head_o,
    output status_e                            head_status_o,
    output logic                               head_claim_valid_o,
    output frame_idx_t                         head_claim_o,
    output logic       [                 63:0] head_blk_step_o,
    output logic                               head_span_low_o,
    output logic                               head_start_low_o,
    output logic       [Cfg.JobQueueDepth-1:0] claim_valid_o,
    output frame_idx_t [Cfg.JobQueueDepth-1:0] claim_start_o,
    output bank_use_t                          bank_use_o
);

  localparam int unsigned Depth = Cfg.JobQueueDepth;
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CntWidth = $clog2(Depth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;

  // The records are written once at the tail and read at the head. The
  // running job stays at the head until its completion is acknowledged.
  eu_job_t    [   Depth-1:0]       entry;
  eu_job_t    [   Depth-1:0]       entry_next;
  logic       [   Depth-1:0]       entry_valid;
  status_e    [   Depth-1:0]       entry_status;
  logic       [   Depth-1:0]       entry_claim_valid;
  frame_idx_t [   Depth-1:0]       entry_claim;
  logic       [   Depth-1:0][63:0] entry_blk_step;
  logic       [   Depth-1:0]       entry_span_low;
  logic       [   Depth-1:0]       entry_start_low;
  frame_idx_t                      drop_last;  // last frame of the dropped burst
  ptr_t                            head;
  ptr_t                            head_next;
  eu_job_t                         head_job_q;
  ptr_t                            tail;
  logic       [CntWidth-1:0]       count;

  // RING LOSSES
  // A dropped burst touches a claim that starts anywhere inside it.
  assign drop_last = {ring_drop_index_i[FrameIdxWidth-1:3], 3'd7};

  // The head counts as running from its start cycle, so a loss in that cycle cannot release the
  // claim of a job that is about to read.
  logic [Depth-1:0] head_running;
  logic [Depth-1:0] ring_hit;  // frames of the claim dropped or failed
  logic [Depth-1:0] capture_hit;  // frames of the claim not captured
  logic             head_held_hit;

  // While capture is off only the head is judged on the held burst. A job behind it is judged
  // once it is the head, so a resume before then leaves it alone.
  assign head_held_hit = held_i && head_job_q.claim_end > held_end_i;

  always_comb begin
    for (int q = 0; q < Depth; q++) begin
      head_running[q] = (ptr_t'(q) == head) && (running_i || start_i);
      ring_hit[q] = (ring_drop_i && drop_last >= entry_claim[q]
                     && ring_drop_index_i < entry[q].claim_end)
                    || (ring_error_i && entry[q].claim_end > commit_ptr_i);
      capture_hit[q] = (stop_i && entry[q].claim_end > stop_index_i)
                       || (ptr_t'(q) == head && head_held_hit);
    end
  end

  // RECORDS
  // The refinement pass rewrites the scale fields of the running job.
  always_comb begin
    entry_next = entry;
    if (update_i) begin
      entry_next[head] = update_job_i;
    end
    if (push_i) begin
      entry_next[tail] = job_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry             <= '0;
      entry_valid       <= '0;
      entry_status      <= '0;
      entry_claim_valid <= '0;
      entry_claim       <= '0;
      entry_blk_step    <= '0;
      entry_span_low    <= '0;
      entry_start_low   <= '0;
      head              <= '0;
      tail              <= '0;
      count             <= '0;
    end else begin
      entry <= entry_next;

      // A queued job hit by a drop, a ring error or a capture stop will not be processed, so
      // its claim goes at once. A running job with the pass still reads frames that are not
      // committed. It is marked as well and keeps its claim until it has drained.
      for (int q = 0; q < Depth; q++) begin
        if (entry_valid[q] && entry_status[q] == StatusOk
            && (!head_running[q] || reading_ahead_i)) begin
          if (ring_hit[q]) begin
            entry_status[q] <= StatusOverrun;
          end else if (capture_hit[q]) begin
            entry_status[q] <= StatusCaptureGap;
          end
          if ((ring_hit[q] || capture_hit[q]) && !head_running[q]) begin
            entry_claim_valid[q] <= 1'b0;
          end
        end
      end

      if (advance_i) begin
        entry_claim[head] <= advance_claim_i;
      end

      // The refinement pass rewrites the scale fields of the running job.
      if (update_i) begin
        entry_blk_step[head] <= update_blk_step_i;
      end

      if (push_i) begin
        entry_valid[tail]       <= 1'b1;
        entry_status[tail]      <= job_i.status;
        entry_claim_valid[tail] <= (job_i.status == StatusOk);
        entry_claim[tail]       <= job_i.claim_start;
        entry_blk_step[tail]    <= blk_step_i;
        entry_span_low[tail]    <= span_low_i;
        entry_start_low[tail]   <= start_low_i;
        tail                    <= tail + 1'b1;
      end

      if (pop_i) begin
        entry_valid[head]       <= 1'b0;
        entry_claim_valid[head] <= 1'b0;
        head                    <= head + 1'b1;
      end

      count <= count + CntWidth'(push_i) - CntWidth'(pop_i);
    end
  end

  // HEAD RECORD
  // The head record is held in its own register, loaded with the next value of the entry that is
  // at the head after this cycle's pop. It therefore equals entry[head] in every cycle and leaves
  // the unit from a flop.
  assign head_next = pop_i ? head + 1'b1 : head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_job_q <= '0;
    end else begin
      head_job_q <= entry_next[head_next];
    end
  end

  // HEAD
  assign full_o             = (count == CntWidth'(Depth));
  assign head_valid_o       = entry_valid[head];
  assign head_o             = head_job_q;
  assign head_status_o      = entry_status[head];
  assign head_claim_valid_o = entry_claim_valid[head];
  assign head_claim_o       = entry_claim[head];
  assign head_blk_step_o    = entry_blk_step[head];
  assign head_span_low_o    = entry_span_low[head];
  assign head_start_low_o   = entry_start_low[head];

  // CLAIMS AND BANKS
  always_comb begin
    bank_use_o = '0;
    for (int q = 0; q < Depth; q++) begin
      claim_valid_o[q] = entry_valid[q] && entry_claim_valid[q];
      claim_start_o[q] = entry_claim[q];
      if (entry_valid[q]) begin
        bank_use_o[TblPreamble][entry[q].mode.pre_bank]   = 1'b1;
        bank_use_o[TblPostamble][entry[q].mode.post_bank] = 1'b1;
        bank_use_o[TblMap][entry[q].mode.map_bank]        = 1'b1;
        bank_use_o[TblDdcFir][entry[q].mode.fir_bank]     = 1'b1;
        bank_use_o[TblRsProto][entry[q].mode.rs_bank]     = 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> count < CntWidth'(Depth) || pop_i);
  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i |-> count != '0 && entry_valid[head]);
  count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == CntWidth'($countones(
      entry_valid
  )));
  update_running_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_i |-> running_i && entry_valid[head] && !pop_i
                 && update_job_i.tag == entry[head].tag);
  head_record_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_job_q == entry[head]);
  tail_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !full_o |-> !entry_valid[tail]);
`endif

endmodule
