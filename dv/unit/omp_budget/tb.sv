`define OMP_EU_FFT
`include "omp_tb.svh"
