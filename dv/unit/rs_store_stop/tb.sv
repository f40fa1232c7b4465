// Resampler unit bench in the reduced configuration, two bursts in flight a port.
`include "rs_bench.svh"
