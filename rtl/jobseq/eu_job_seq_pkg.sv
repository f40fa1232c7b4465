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

  // Outputs the postamble span reads from t_post on, with the fine-timing lags.
  function automatic logic [15:0] post_span(input eu_mode_t mode);
    return mode.refine_enable ? 16'(mode.post_len) + 16'(mode.refine_win) + 16'(FineLags) : '0;
  endfunction

  // Frames the resampler reads below the position of its first output.
  function automatic frame_idx_t read_back(input eu_mode_t mode);
    return FrameIdxWidth'(6'((mode.rs_taps - 7'd1) >> 1));
  endfunction

  // A read from frame p - back lies below frame 0. A frame with the top bit set is a position
  // that already went below zero, because real indices stay below 2^47.
  function automatic logic read_below_zero(input frame_idx_t frame, input frame_idx_t back);
    return frame[FrameIdxWidth-1] || (frame < back);
  endfunction

endpackage
