// Detector unit bench, shared by the det_ tests.
module tb;
  det_harness u_harness ();
endmodule
