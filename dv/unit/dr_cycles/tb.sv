// Cycles of the pass at the largest window and reference length.
`include "dr_bench.svh"
