`include "cfo_tb.svh"
