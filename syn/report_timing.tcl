source $::env(SCRIPTS_DIR)/load.tcl

# DESIGN
# A routed design is timed on extracted parasitics with propagated clocks, a synthesized one on
# ideal clocks and no wires, which is an estimate of logic depth only.
set results $::env(RESULTS_DIR)
set stage $::env(REPORT_STAGE)
if {$stage == "route"} {
  load_design 5_route.odb 5_route.sdc
  set_propagated_clock [all_clocks]
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $results/5_route.spef
  read_spef $results/5_route.spef
} else {
  load_design 1_synth.odb 1_synth.sdc
  set sta_recovery_removal_checks_enabled 0
}
set report $::env(REPORTS_DIR)/${stage}_timing.rpt
set out [open $report w]

proc put_line {out text} {
  puts $out $text
  puts $text
}

# SUMMARY PER CORNER
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -scene $corner -max]
  set hold  [sta::worst_slack -scene $corner -min]
  put_line $out [format "corner %s setup_ws %.1f hold_ws %.1f" $corner $setup $hold]
}

# ROUTING
# A signal net with two or more pins and no wire counts as unrouted.
if {$stage == "route"} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] == "NULL"} {
      incr unrouted
    }
  }
  set drc_count 0
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  if {[file exists $drc_file]} {
    set handle [open $drc_file]
    set drc_count [regexp -all -line {^\s*violation type} [read $handle]]
    close $handle
  }
  put_line $out "nets [llength [[ord::get_db_block] getNets]] unrouted $unrouted router_drc $drc_count"
}
close $out

report_tns -max >> $report

# WORST PATHS AT WC
report_checks -scenes WC -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -format end >> $report
report_checks -scenes WC -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 >> $report
report_checks -scenes BC -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -format end >> $report
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $report

# VERDICT
# After routing, a negative slack, an unrouted net or a router violation fails the run.
if {$stage == "route"} {
  set failed [expr {$unrouted > 0 || $drc_count > 0}]
  foreach corner $::env(CORNERS) {
    if {[sta::worst_slack -scene $corner -max] < 0 || [sta::worst_slack -scene $corner -min] < 0} {
      set failed 1
    }
  }
  if {$failed} {
    puts "layout checks failed, see $report"
    exit 1
  }
}
