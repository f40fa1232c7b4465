// Detector test on a reference length change between packets, cases written by gen.py.
module tb;
  det_harness u_harness ();
endmodule
