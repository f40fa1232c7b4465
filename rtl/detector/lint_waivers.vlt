`verilator_config

// Every module takes the configuration struct, including those whose sizes
// are fixed by the detector package.
lint_off -rule UNUSEDPARAM -file "*rtl/detector/*" -match "*'Cfg'*"

// The detector reads only its own fields of the active configuration set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_det*.sv" -match "*'mode_i'*"

// Mantissa products are truncated to their top 16 bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_det_pkg.sv" -match "*'product'*"

// Outputs of library modules that the detector does not need are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/detector/*"

// Assertions name the reset in disable iff.
lint_off -rule SYNCASYNCNET -file "*rtl/detector/*"

// The window energy in the pass tag is spent by the metric stage.
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_detector.sv" -match "*'metric_tag'*"

// Preamble crossings carry no packet slot.
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_detector.sv" -match "*'peak_pre'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_det_event.sv" -match "*'peak_pre_i'*"

// The postamble slot travels with the decision, not with the aligned peak.
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_detector.sv" -match "*'align_peak'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_det_event.sv" -match "*'align_peak_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_det_event.sv" -match "*'peak_post_i'*"

// The decision position is spent by the event stage, after the queue.
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_detector.sv" -match "*'queue_in'*"

// A table write matters to the issue only by its bank and table.
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_det_issue.sv" -match "*'tbl_wr_i'*"

// The correlation and profile stores of a tracker exist only with KeepCorr.
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_det_track.sv" -match "*'corr_addr_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_det_track.sv" -match "*'profile_re_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/eu_det_track.sv" -match "*'profile_raddr_i'*"
