// Image rejection of the prototype and of the resampled output.
`include "rs_bench.svh"
