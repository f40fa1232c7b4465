// Detector test on correlator cost with two 4,096-sample references, cases written by gen.py.
module tb;
  det_harness u_harness ();
endmodule
