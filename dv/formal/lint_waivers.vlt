`verilator_config

// The property checkers name the asynchronous reset in their clocked assertions.
lint_off -rule SYNCASYNCNET -file "*dv/formal/*"

// Each proof harness starts in reset from the initial value of its reset flop.
lint_off -rule PROCASSINIT -file "*dv/formal/*_fv.sv"

// The manager proof checks the memory ports, so the AXI data and addresses are left unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/eu_axi_mgr_fv.sv" -match "*axi_req*"

// The scheduler proof checks commands and slots, so its status outputs are left unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/eu_blk_sched_fv.sv"

// The ring writer proof checks its AWs, so its pointer, drop and error outputs are left unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/eu_ring_wr_fv.sv"
