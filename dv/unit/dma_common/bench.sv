// DMA unit bench, the case chosen by plusargs.
module tb;
  dma_harness u_harness ();
endmodule
