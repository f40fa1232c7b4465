// Combiner unit bench, shared by the comb_ tests.
`include "comb_tb.svh"
