`include "fft_tb.svh"
