// Cycles per block against the MAC-lane budget.
`include "rs_bench.svh"
