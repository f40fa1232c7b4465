// SLVERR on ring reads and DECERR on scratch writes set axi_error, and later blocks are clean.
`include "rs_bench.svh"
