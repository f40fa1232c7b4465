// eu_job_seq unit bench, every test compiled in and chosen by +test=NAME.
module tb;
  import eu_pkg::*;

  `include "seq_harness.svh"

  if (1) begin : g_claim_edge
    `include "seq_claim_edge/test.svh"
  end

  if (1) begin : g_capture_stop
    `include "seq_capture_stop/test.svh"
  end

  if (1) begin : g_capture_drain
    `include "seq_capture_drain/test.svh"
  end

  if (1) begin : g_claims
    `include "seq_claims/test.svh"
  end

  if (1) begin : g_doppler
    `include "seq_doppler/test.svh"
  end

  if (1) begin : g_nodesc
    `include "seq_nodesc/test.svh"
  end

  if (1) begin : g_nopost
    `include "seq_nopost/test.svh"
  end

  if (1) begin : g_queue
    `include "seq_queue/test.svh"
  end

  if (1) begin : g_refine
    `include "seq_refine/test.svh"
  end

  if (1) begin : g_refine_claims
    `include "seq_refine_claims/test.svh"
  end

  if (1) begin : g_refine_overrun
    `include "seq_refine_overrun/test.svh"
  end

  if (1) begin : g_refine_stop
    `include "seq_refine_stop/test.svh"
  end

  if (1) begin : g_reset
    `include "seq_reset/test.svh"
  end

  if (1) begin : g_sched
    `include "seq_sched/test.svh"
  end

endmodule
