// OMP unit bench with the FFT model.
`include "omp_tb.svh"
