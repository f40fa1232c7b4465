`verilator_config

// Assertions name the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/dma/*"

// Port structs carry fields for other units, and the job record is read for its mode bits only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/*" -match "*signal are not used: '*_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/eu_dma.sv" -match "*'cpl_q'*"
