// Detector test on two fading paths, same-path postamble rule, cases written by gen.py.
module tb;
  det_harness u_harness ();
endmodule
