# Core clock 333 MHz and TDM bit clock 24.576 MHz, asynchronous to each other.
# The same file serves the block and a single unit, so ports are looked up with -quiet.
# The flow reads clk_period by name to give synthesis its delay target.
set clk_period 3000
set bclk_period 40690

# CLOCKS
create_clock -name clk -period $clk_period [get_ports clk_i]

set bclk_port [get_ports -quiet tdm_bclk_i]
if {[llength $bclk_port] > 0} {
  create_clock -name tdm_bclk -period $bclk_period $bclk_port
  set_clock_groups -asynchronous -group {clk} -group {tdm_bclk}
}

# PORT GROUPS
set clock_ports [get_ports -quiet {clk_i tdm_bclk_i}]
set reset_ports [get_ports -quiet {rst_ni tdm_rst_ni}]
set tdm_inputs  [get_ports -quiet {tdm_fsync_i tdm_data_i*}]
set core_inputs [all_inputs]
foreach port [concat $clock_ports $reset_ports $tdm_inputs] {
  set core_inputs [delete_from_list $core_inputs $port]
}

# CORE PORTS
# The APB and AXI neighbours are registered, so each side of a port gets 40% of the period.
set_input_delay  -clock clk -max [expr {$clk_period * 0.40}] $core_inputs
set_input_delay  -clock clk -min [expr {$clk_period * 0.05}] $core_inputs
set_output_delay -clock clk -max [expr {$clk_period * 0.40}] [all_outputs]
set_output_delay -clock clk -min [expr {$clk_period * 0.05}] [all_outputs]

# TDM PORTS
if {[llength $tdm_inputs] > 0} {
  set_input_delay -clock tdm_bclk -max [expr {$bclk_period * 0.30}] $tdm_inputs
  set_input_delay -clock tdm_bclk -min [expr {$bclk_period * 0.05}] $tdm_inputs
}

# RESETS
# Both resets are released through eu_rst_sync, so the pins themselves carry no timing.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
