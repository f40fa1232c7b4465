// Refined lags, profiles and fine timing against the model on the same span samples.
`include "dr_bench.svh"
