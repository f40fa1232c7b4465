set top $::env(DESIGN_NAME)
set all_modules [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]

# UNITS TO EMPTY BOXES
# Each unit takes the plain module name that its own synthesis run gives it, so the unit netlists
# link under the glue netlist. The instance must be retyped as well, because rename leaves it.
foreach unit $::env(BLOCK_UNITS) {
  set modules [lsearch -all -inline -regexp $all_modules "^\\\\?${unit}\\\$${top}\\.\[^.\]+\$"]
  if { [llength $modules] != 1 } {
    error "unit $unit: expected one instance directly under $top, found [llength $modules]"
  }
  set module [lindex $modules 0]
  yosys blackbox $module
  yosys rename $module $unit
  yosys chtype -map $module $unit
}

# Drop the units' submodules
hierarchy -top $top
