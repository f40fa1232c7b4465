`include "comb_tb.svh"
