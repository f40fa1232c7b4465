`verilator_config

// The FFT tests cover eu_fft. Benches that only use it as an engine leave its points out, because
// the coverage code of the twiddle ROM alone is about half of their slow C++ and slows every build.
coverage_off -file "*/rtl/fft/*"
