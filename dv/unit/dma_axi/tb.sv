// The ring test with eu_axi_mgr and the AXI memory model behind the DMA ports.
module tb;
  dma_harness #(
      .FetchError(1'b0),
      .NumJobs   (10),
      .RingCount (4),
      .ResetJob  (6)
  ) u_harness ();
endmodule
