`verilator_config

// Assertions name the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/jobseq/*"

// Every module takes the configuration struct, used or not.
lint_off -rule UNUSEDPARAM -file "*rtl/jobseq/*" -match "*'Cfg'*"

// Port structs and the mode snapshot carry fields for other units.
lint_off -rule UNUSEDSIGNAL -file "*rtl/jobseq/*" -match "*signal are not used: '*_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/jobseq/*" -match "*function variable are not used: 'mode'*"

// Sequencing waits on done pulses, so busy, remainder and zero flags stay open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/jobseq/eu_doppler_est.sv" -match "*'div_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/jobseq/eu_doppler_est.sv" -match "*'div_rem'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/jobseq/eu_doppler_est.sv" -match "*'div_zero'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/jobseq/eu_doppler_est.sv" -match "*'mul_busy'*"

// Only the rounded middle word of the shifted carrier product is kept.
lint_off -rule UNUSEDSIGNAL -file "*rtl/jobseq/eu_doppler_est.sv" -match "*'carrier_out_prod'*"

// Testbenches probe the watchdog at the top of the sequencer.
lint_off -rule UNUSEDSIGNAL -file "*rtl/jobseq/eu_job_seq.sv" -match "*'watchdog_expired'*"
