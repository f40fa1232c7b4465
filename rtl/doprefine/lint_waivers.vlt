`verilator_config

// Assertions name the reset in disable iff.
lint_off -rule SYNCASYNCNET -file "*rtl/doprefine/*"

// The pass reads only its own fields of the job record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/doprefine/eu_dr_seq.sv" -match "*'job_i'*"

// Outputs of library modules that the pass does not need are left open, and the fine
// timing's grid powers are taps for the unit test.
lint_off -rule PINCONNECTEMPTY -file "*rtl/doprefine/*"

// The alignment is used inside the peak search, and its copy is kept for the unit test.
lint_off -rule UNUSEDSIGNAL -file "*rtl/doprefine/eu_dop_refine.sv" -match "*'align'*"

// The rounded time keeps the integer part and 8 fractional bits of the sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/doprefine/eu_dr_seq.sv" -match "*'total'*"

// Chosen peaks lie inside the window, so the sign bit of their index is dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/doprefine/eu_dr_profile.sv" -match "*'peak_p*_q'*"

// The channel sum ignores the span's last flag, which the profile checks.
lint_off -rule UNUSEDSIGNAL -file "*rtl/doprefine/eu_dr_psum.sv" -match "*'power_i'*"
