// Refinement spans at step 1 + a streamed to the pass, and an abort inside one.
`include "rs_bench.svh"
