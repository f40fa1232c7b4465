// Detector test on hold, blanking, threshold, two packets, drop and timeout, cases written by gen.py.
module tb;
  det_harness u_harness ();
endmodule
