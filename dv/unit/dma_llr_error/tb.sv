// Refused LLR words in the middle of most jobs' buffers, one or two a job.
module tb;
  dma_harness #(
      .FetchError(1'b0),
      .NumJobs   (12),
      .RingCount (4),
      .LlrErrors (1'b1)
  ) u_harness ();
endmodule
