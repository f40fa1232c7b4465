`verilator_config

// The scratch layout functions take the whole mode set and read only the block format fields.
lint_off -rule UNUSEDSIGNAL -file "*eu_pkg.sv" -match "*function variable are not used: 'm'*"
