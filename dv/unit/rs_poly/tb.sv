// Resampler against the float model and resample_poly, and at the last phase.
`include "rs_bench.svh"
