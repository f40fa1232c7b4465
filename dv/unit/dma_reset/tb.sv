// Core reset with output writes in flight, then a fetch in the first cycle after it.
module tb;
  dma_harness #(
      .FetchError(1'b0),
      .NumJobs   (8),
      .RingCount (4),
      .ResetJob  (4)
  ) u_harness ();
endmodule
