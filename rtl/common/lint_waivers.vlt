`verilator_config

// Assertions name the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/common/*"

// The pipeline assertions look back the whole latency of the CORDIC and the
// reciprocal square root, a shift register of about 20 bits in simulation only.
lint_off -rule TICKCOUNT -file "*rtl/common/eu_valid_pipe.sv"

// The reset synchronizer's chain has a start value in simulation (see eu_rst_sync.sv).
lint_off -rule PROCASSINIT -file "*rtl/common/eu_rst_sync.sv"
