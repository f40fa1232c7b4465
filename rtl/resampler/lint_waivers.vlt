`verilator_config

// Assertions name the reset in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/resampler/*"

// The job record and command carry fields of every unit, and each memory port
// uses only its read or its write half.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resampler/eu_resampler.sv" -match "*'job_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/resampler/eu_resampler.sv" -match "*'cmd_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/resampler/eu_rs_fetch.sv" -match "*'rd_rsp_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/resampler/eu_rs_store.sv" -match "*'wr_rsp_i'*"

// Only the integer part of the block span sets the last frame read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resampler/eu_resampler.sv" -match "*'span_q'*"

// The rotation phase is taken modulo one cycle, so the high product bits are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resampler/eu_rs_fetch.sv" -match "*'phase_product'*"

// The four CORDIC lanes run in lock step, and lane 0 carries valid and tag for all.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resampler/eu_rs_fetch.sv" -match "*'lane_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/resampler/eu_rs_fetch.sv" -match "*'lane_tag'*"

// The weight is used before the MAC stage, so its copy there is dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resampler/eu_rs_core.sv" -match "*'mac_tag'*"

// The writer's copy of its group is taken with the group's base address, so the copy's group
// number stays unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resampler/eu_rs_store.sv" -match "*'group_q'*"

// The group queue holds two entries by construction, so its count stays open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/resampler/eu_rs_store.sv" -match "*'count_o'*"

// The start and count of a span request are taken as it is accepted, so their copies
// in the held request stay unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/resampler/eu_resampler.sv" -match "*'span_req_q'*"

// The span point queue is held to its depth by credits, so its count stays open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/resampler/eu_resampler.sv" -match "*'count_o'*"
