`verilator_config

// Assertions name the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/ring/*"

// The mode set carries the fields of every unit, and the writer reads the ring
// fields. The write port ignores the read half of the memory response.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ring/*" -match "*signal are not used: 'mode_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ring/*" -match "*signal are not used: 'mem_rsp_i'*"

// Occupancy of the slot FIFOs is bounded by the slot pointers, so their counts stay open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/ring/eu_ring_wr.sv" -match "*'count_o'*"
