// FFT unit bench, shared by the fft_ tests.
`include "fft_tb.svh"
