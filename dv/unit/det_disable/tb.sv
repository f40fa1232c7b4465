// Detector test on disable in the middle of a packet, cases written by gen.py.
module tb;
  det_harness u_harness ();
endmodule
