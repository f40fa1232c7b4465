// A ring read error inside a refinement span.
`include "rs_bench.svh"
