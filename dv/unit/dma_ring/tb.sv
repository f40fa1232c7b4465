// Ten jobs on a four-entry ring with tail writes during fetches, overflows and aborts.
module tb;
  dma_harness #(
      .FetchError(1'b0),
      .NumJobs   (10),
      .RingCount (4)
  ) u_harness ();
endmodule
