// Ring wrap inside a block, and reads held back by the committed pointer.
`include "rs_bench.svh"
