`verilator_config

// Outputs of library modules that the estimator does not need are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/omp/*"
// Assertions name the reset in disable iff.
lint_off -rule SYNCASYNCNET -file "*rtl/omp/*"
// Every module takes the configuration struct.
lint_off -rule UNUSEDPARAM -file "*rtl/omp/eu_omp_phasor.sv" -match "*'Cfg'*"
lint_off -rule UNUSEDPARAM -file "*rtl/omp/eu_omp_job.sv" -match "*'Cfg'*"
// The estimator reads only its own fields of the job, the block command and the info beat.
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_job.sv" -match "*'job_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_ctx.sv" -match "*'mode_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp.sv" -match "*'cmd_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp.sv" -match "*'cfo_info_q'*"
// The transform exponent does not change which atom is largest.
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_corr.sv" -match "*'fft_rsp_i'*"
// The read port never writes and the write port never reads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_load.sv" -match "*'rd_rsp_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_wr.sv" -match "*'wr_rsp_i'*"
// Pass tags carry fields that only some stages use.
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_mac.sv" -match "*'total_tag_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_qr.sv" -match "*'op_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_qr.sv" -match "*'issue_op'*"
// Bits below the rounding point, and the sign of values known to be positive.
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_pkg.sv" -match "*'scaled'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_pkg.sv" -match "*'a'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_pkg.sv" -match "*'b'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp_qr.sv" -match "*'energy_before'*"
// The stop thresholds of the contexts are read by the unit testbenches' energy trace.
lint_off -rule UNUSEDSIGNAL -file "*rtl/omp/eu_omp.sv" -match "*'threshold_q'*"
