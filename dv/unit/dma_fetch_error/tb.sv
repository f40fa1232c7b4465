// A descriptor read that fails holds desc_error_o until it is cleared, then the ring resumes.
module tb;
  dma_harness #(
      .FetchError(1'b1),
      .NumJobs   (6),
      .RingCount (8)
  ) u_harness ();
endmodule
