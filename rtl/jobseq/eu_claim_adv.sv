// Ring claim advance of the running job as its blocks are resampled.
module eu_claim_adv
  import eu_pkg::*;
  import eu_job_seq_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault,
    parameter int unsigned FilterGuard = 4  // frames kept beyond half the resampler taps
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              job_start_i,
    input  eu_job_t           head_job_i,
    input  logic       [63:0] head_blk_step_i,
    input  logic              head_claim_valid_i,
    input  frame_idx_t        head_claim_i,
    input  logic              refine_update_i,
    input  logic       [79:0] refined_start_i,
    input  logic              rs_advance_i,
    output logic              advance_o,
    output frame_idx_t        claim_o
);

  // The running claim follows the start of the next block's input window,
  // less the filter margin. The 80-bit position is summed in two halves.
  typedef enum logic [1:0] {
    AdvanceIdle,
    AdvanceLow,
    AdvanceHigh,
    AdvanceApply
  } advance_state_e;

  advance_state_e                   advance_state;
  logic           [           79:0] window_pos;  // input position of the next block, 48.32
  logic           [           39:0] window_low;
  logic                             window_carry;
  logic           [            7:0] advance_pending;  // resampler dones not applied yet
  frame_idx_t                       run_margin;
  logic           [           79:0] head_blk_step;
  logic                             advance_take;
  logic           [FrameIdxWidth:0] window_difference;

  assign head_blk_step = 80'(head_blk_step_i);
  assign advance_take = (advance_state == AdvanceIdle) && (advance_pending != '0);
  assign window_difference = {1'b0, window_pos[79:32]} - {1'b0, run_margin};
  assign advance_o         = (advance_state == AdvanceApply) && head_claim_valid_i
                             && (claim_o > head_claim_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_state   <= AdvanceIdle;
      window_pos      <= '0;
      window_low      <= '0;
      window_carry    <= 1'b0;
      advance_pending <= '0;
      claim_o         <= '0;
      run_margin      <= '0;
    end else if (job_start_i) begin
      advance_state   <= AdvanceIdle;
      window_pos      <= head_job_i.rs_start;
      advance_pending <= '0;
      run_margin      <= filter_margin(head_job_i.mode, FilterGuard);
    end else if (refine_update_i) begin
      advance_state   <= AdvanceIdle;
      window_pos      <= refined_start_i;
      advance_pending <= '0;
    end else begin
      advance_pending <= advance_pending + 8'(rs_advance_i) - 8'(advance_take);
      unique case (advance_state)
        AdvanceIdle: begin
          if (advance_take) begin
            {window_carry, window_low} <= {1'b0, window_pos[39:0]} + {1'b0, head_blk_step[39:0]};
            advance_state <= AdvanceLow;
          end
        end
        AdvanceLow: begin
          window_pos <= {window_pos[79:40] + head_blk_step[79:40] + 40'(window_carry), window_low};
          advance_state <= AdvanceHigh;
        end
        AdvanceHigh: begin
          claim_o <= window_difference[FrameIdxWidth] ? '0 : window_difference[FrameIdxWidth-1:0];
          advance_state <= AdvanceApply;
        end
        AdvanceApply: advance_state <= AdvanceIdle;
        default:      advance_state <= AdvanceIdle;
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  pending_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !job_start_i && !refine_update_i && rs_advance_i && !advance_take |-> advance_pending != '1);
`endif

endmodule
