// Detector test on chirp references, cases written by gen.py.
module tb;
  det_harness u_harness ();
endmodule
