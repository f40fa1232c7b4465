`verilator_config

// Assertions name the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/cfo/*"

// Every module takes the configuration struct, used or not.
lint_off -rule UNUSEDPARAM -file "*rtl/cfo/*" -match "*'Cfg'*"

// Port structs, the job record and the mode snapshot carry fields for other units.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfo/*" -match "*signal are not used: '*_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfo/eu_cfo.sv" -match "*'cmd_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfo/eu_cfo_search.sv" -match "*'cmd_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfo/*" -match "*'eval_head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfo/eu_cfo.sv" -match "*'point_eval'*"

// Unused FIFO counts and flags, and the divider's remainder.
lint_off -rule PINCONNECTEMPTY -file "*rtl/cfo/*"

// The channel search returns 8 when no channel is left, the index uses three bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfo/eu_cfo_search.sv" -match "*'first_ch'*"

// Energies are never negative and are compared without the sign bit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfo/eu_cfo_search.sv" -match "*'best_energy_q'*"

// The rotation phase is taken modulo one cycle.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfo/eu_cfo_feed.sv" -match "*'stage2_product_q'*"

// The oldest lane of the packing shift register is dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/cfo/eu_cfo_writer.sv" -match "*'y_word_q'*"
