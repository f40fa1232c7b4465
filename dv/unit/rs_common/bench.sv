// Resampler unit bench, shared by the rs_ tests.
`include "rs_bench.svh"
