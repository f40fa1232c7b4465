`verilator_config

// Assertions name the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/combiner/*"

// Library instances leave their tag, valid or count outputs open where a sibling instance
// of the same latency already carries them.
lint_off -rule PINCONNECTEMPTY -file "*rtl/combiner/*"

// Port structs and info words carry fields for other units; the job record is read for its
// mode bits and scratch base only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/combiner/*" -match "*signal are not used: '*_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/combiner/eu_comb_fetch.sv" -match "*'info_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/combiner/eu_combiner.sv" -match "*'cmd_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/combiner/eu_combiner.sv" -match "*'map_head'*"

// Normalizers keep only the mantissa bits below the hidden one.
lint_off -rule UNUSEDSIGNAL -file "*rtl/combiner/*" -match "*function variable are not used: 'norm'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/combiner/*" -match "*function variable are not used: 'mant'*"
