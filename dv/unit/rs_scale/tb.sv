// Resampler at a scale of exactly 0 and of +-1%.
`include "rs_bench.svh"
