`include "omp_tb.svh"
