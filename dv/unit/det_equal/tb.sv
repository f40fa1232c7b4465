// Detector test on equal preamble and postamble references, cases written by gen.py.
module tb;
  det_harness u_harness ();
endmodule
