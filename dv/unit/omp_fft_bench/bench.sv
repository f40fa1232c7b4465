// OMP unit bench with eu_fft.
`define OMP_EU_FFT
`include "omp_tb.svh"
