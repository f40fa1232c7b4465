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
puts "design loaded at [clock format [clock seconds] -format %T]"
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
  put_line $out [format "corner %s setup_tns %.1f hold_tns %.1f" $corner \
    [sta::total_negative_slack -scene $corner -max] [sta::total_negative_slack -scene $corner -min]]
}

# RECOVERY AND REMOVAL
# The resizer buffers the reset nets after global placement, and from there on the stages run
# with the checks on, so the routed design is timed on its reset pins as well.
if {$stage == "route"} {
  if {!$sta_recovery_removal_checks_enabled} {
    error "recovery and removal checks are off"
  }
  set line "recovery_removal on"
  foreach {corner kind} {WC max BC min} {
    set paths [find_timing_paths -scenes $corner -path_delay $kind -path_group asynchronous]
    if {[llength $paths] == 0} {
      append line " $corner none"
    } else {
      append line [format " %s %.1f" $corner [get_property [lindex $paths 0] slack]]
    }
  }
  put_line $out $line
}

# RESET TREES
# Before placement each synchronized reset is one unbuffered net to every unit, which puts tens of
# nanoseconds on any path through it. A second figure cuts the paths from the synchronizers, as the
# unit runs cut their reset ports, and the path lists below keep the cut.
if {$stage == "synth"} {
  set reset_flops {}
  foreach cell [get_cells -quiet -hierarchical *rst_sync*] {
    if {[get_property $cell is_hierarchical]} {
      set reset_flops [concat $reset_flops [get_cells -quiet [get_full_name $cell]/*]]
    } else {
      lappend reset_flops $cell
    }
  }
  if {[llength $reset_flops] > 0} {
    set_false_path -from $reset_flops
    put_line $out [format "reset trees cut at %d cells, corner WC setup_ws %.1f" \
      [llength $reset_flops] [sta::worst_slack -scene WC -max]]
  }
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
  # The router writes its report even when it is empty, so a missing one is an error.
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  set handle [open $drc_file]
  set drc_count [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  put_line $out "nets [llength [[ord::get_db_block] getNets]] unrouted $unrouted router_drc $drc_count"
}

# CELLS AND AREA
# Areas come from the Liberty views, so they match Yosys' statistics rather than the scaled LEF.
if {$stage == "synth"} {
  set masters [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    dict incr masters [[$inst getMaster] getName]
  }
  set cells 0
  set area 0.0
  set macro_count 0
  set macro_area 0.0
  set macro_lines {}
  foreach master [lsort [dict keys $masters]] {
    set count [dict get $masters $master]
    set cell_area [get_property [lindex [get_lib_cells */$master] 0] area]
    if {[[[ord::get_db] findMaster $master] getType] == "BLOCK"} {
      incr macro_count $count
      set macro_area [expr {$macro_area + $count * $cell_area}]
      lappend macro_lines [format "macro %s %d" $master $count]
    } else {
      incr cells $count
      set area [expr {$area + $count * $cell_area}]
    }
  }
  put_line $out [format "cells %d area %.1f macros %d macro_area %.1f" $cells $area $macro_count \
    $macro_area]
  foreach line $macro_lines {
    put_line $out $line
  }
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

# WORST PATHS BY KIND AT WC
# Port paths of a unit run alone carry the external delays of the constraint file, so the
# flop-to-flop list is the one that holds for a unit inside the block. It is found by cutting the
# port paths, which is much faster than -from and -to lists of every register pin.
proc put_paths {out kind paths} {
  if {[llength $paths] == 0} {
    puts $out [format "%-6s none" $kind]
    return
  }
  foreach path $paths {
    puts $out [format "%-6s %9.1f  %s -> %s" $kind [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

set out [open $report a]
puts $out "\nkind       slack  startpoint -> endpoint"
put_paths $out worst [find_timing_paths -scenes WC -path_delay max -group_path_count 20 \
  -endpoint_path_count 1 -sort_by_slack]
if {$stage == "synth"} {
  set_false_path -from [all_inputs -no_clocks]
  set_false_path -to [all_outputs]
  put_paths $out r2r [find_timing_paths -scenes WC -path_delay max -group_path_count 10 \
    -endpoint_path_count 1 -sort_by_slack]
}
close $out
puts "report written at [clock format [clock seconds] -format %T]"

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
