// Job abort and ring read errors during the pass.
`include "dr_bench.svh"
