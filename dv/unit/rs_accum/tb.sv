// Phase accumulator and output count over a many-block job.
`include "rs_bench.svh"
