// Refinement unit bench, shared by dr_abort, dr_basic and dr_cycles.
`include "dr_bench.svh"
