`verilator_config

// Assertions name the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/axi/*"
