// Job states and frame arithmetic shared by the job sequencer's sub-modules.
package eu_job_seq_pkg;
  import eu_pkg::*;

  // Testbenches read the job state by its number, so the order must stay.
  typedef enum logic [2:0] {
    JobIdle,
    JobRefine,
    JobRescale,
    JobRun,
    JobDrain,
    JobCpl,
    JobWait
  } job_state_e;

  // Frames read on either side of an output by the resampler filter.
  function automatic frame_idx_t filter_margin(input eu_mode_t mode, input int unsigned guard);
    return ((FrameIdxWidth'(mode.rs_taps) + 1'b1) >> 1) + FrameIdxWidth'(guard);
  endfunction

  // Lags that fine timing reads on either side of a peak at the window edge.
  localparam int unsigned FineLags = 4;

  // Refinement window W_r within the pass's own limit.
  function automatic logic [11:0] refine_window(input eu_mode_t mode, input logic [11:0] win_max);
    return (mode.refine_win > win_max) ? win_max : mode.refine_win;
  endfunction

  // Outputs of the postamble span after the one at t_post, L_post + W - 1. The pass's
  // snapshots lie inside the span, because its peaks are held W - 4 lags from the centre.
  function automatic logic [15:0] post_span(input eu_mode_t mode, input logic [11:0] win_max);
    logic [15:0] outputs;
    outputs = 16'(mode.post_len) + 16'(refine_window(mode, win_max));
    return (mode.refine_enable && outputs != '0) ? outputs - 1'b1 : '0;
  endfunction

  // Frames the resampler reads below the position of its first output.
  function automatic frame_idx_t read_back(input eu_mode_t mode);
    return FrameIdxWidth'(6'((mode.rs_taps - 7'd1) >> 1));
  endfunction

  // Frames the resampler reads above the position of its last output.
  function automatic frame_idx_t read_ahead(input eu_mode_t mode);
    return FrameIdxWidth'(mode.rs_taps >> 1);
  endfunction

  // A read from frame p - back lies below frame 0. A frame with the top bit set is a position
  // that already went below zero, because real indices stay below 2^47.
  function automatic logic read_below_zero(input frame_idx_t frame, input frame_idx_t back);
    return frame[FrameIdxWidth-1] || (frame < back);
  endfunction

endpackage
