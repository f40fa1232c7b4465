// Core reset in the middle of a block, then a fresh job from the first cycle after it.
`include "rs_bench.svh"
