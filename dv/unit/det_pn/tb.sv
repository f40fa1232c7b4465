// Detector test on pseudo-noise references of 64, 512 and 4,096 samples, cases written by gen.py.
module tb;
  det_harness u_harness ();
endmodule
