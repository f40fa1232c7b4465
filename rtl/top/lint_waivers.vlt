`verilator_config

// The checks and the port B request of the FFT share read their inputs only
// in assertions, which a lint run without --assert does not count as use.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/eu_rx_checks.sv" -match "*signal are not used: '*_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/eu_fft_share.sv" -match "*signal are not used: 'omp_req_i'*"
