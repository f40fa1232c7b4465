// Carrier Doppler rotation ahead of the filter keeps a shifted band.
`include "rs_bench.svh"
