// Abort in the middle of a block drains every burst, then a fresh job runs.
`include "rs_bench.svh"
