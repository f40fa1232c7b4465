`verilator_config

// Assertions name the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/capture/*"

// The mode set carries the fields of every unit, and the capture units read a few.
lint_off -rule UNUSEDSIGNAL -file "*rtl/capture/*" -match "*signal are not used: 'mode_i'*"

// The DDC takes only the remainder of its realignment divider.
lint_off -rule PINCONNECTEMPTY -file "*rtl/capture/eu_ddc.sv"

// A pruned CIC stage ignores the low bits of its input, which the stage before drives as zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/capture/eu_cic_stage.sv" -match "*'low_i'*"
