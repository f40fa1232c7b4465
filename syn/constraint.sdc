# The same file serves the block and a single unit, so ports are looked up with -quiet.
# The flow reads clk_period by name to give synthesis its delay target.
set clk_period 3000
set bclk_period 40690

# CLOCKS
create_clock -name clk -period $clk_period [get_ports clk_i]

set bclk_port [get_ports -quiet tdm_bclk_i]
if {[llength $bclk_port] > 0} {
  create_clock -name tdm_bclk -period $bclk_period $bclk_port
}

# CLOCK CROSSINGS
# Every path between the two clocks ends in a two-flop synchronizer: the Gray-coded pointers of
# eu_async_fifo, the capture's event toggles and the reset releases. The FIFO words are read only
# after the write pointer has passed its synchronizer, so they are held to the same bound. A core
# period keeps the pointer bits within one sample of each other without tying the clocks'
# phases, which a plain false path would not. Hold between the clocks has no meaning for
# unrelated edges and is cut.
if {[llength $bclk_port] > 0} {
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tdm_bclk]
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks tdm_bclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks tdm_bclk]
  set_false_path -hold -from [get_clocks tdm_bclk] -to [get_clocks clk]
}

# PORT GROUPS
# Struct ports are flattened into one bus each, so the five AXI channels share the bus names of
# axi_req_o and axi_rsp_i. Whatever no group names is a unit's own port when a unit runs alone.
set clock_ports  [get_ports -quiet {clk_i tdm_bclk_i}]
set reset_ports  [get_ports -quiet {rst_ni tdm_rst_ni}]
set tdm_inputs   [get_ports -quiet {tdm_fsync_i tdm_data_i*}]
set apb_inputs   [get_ports -quiet {apb_req_i*}]
set apb_outputs  [get_ports -quiet {apb_rsp_o*}]
set axi_inputs   [get_ports -quiet {axi_rsp_i*}]
set axi_outputs  [get_ports -quiet {axi_req_o*}]
set irq_outputs  [get_ports -quiet {irq_o}]

set unit_inputs [all_inputs]
foreach port [concat $clock_ports $reset_ports $tdm_inputs $apb_inputs $axi_inputs] {
  set unit_inputs [delete_from_list $unit_inputs $port]
}
set unit_outputs [all_outputs]
foreach port [concat $apb_outputs $axi_outputs $irq_outputs] {
  set unit_outputs [delete_from_list $unit_outputs $port]
}

proc core_port_delay {direction ports max_share min_share} {
  if {[llength $ports] == 0} {
    return
  }
  set period $::clk_period
  if {$direction == "in"} {
    set_input_delay -clock clk -max [expr {$period * $max_share}] $ports
    set_input_delay -clock clk -min [expr {$period * $min_share}] $ports
  } else {
    set_output_delay -clock clk -max [expr {$period * $max_share}] $ports
    set_output_delay -clock clk -min [expr {$period * $min_share}] $ports
  }
}

# CORE PORTS
# The APB and AXI neighbours and the units around a unit are registered, so each side of a port
# gets 40% of the period. The interrupt takes the same figures.
core_port_delay in  $apb_inputs   0.40 0.05
core_port_delay out $apb_outputs  0.40 0.05
core_port_delay in  $axi_inputs   0.40 0.05
core_port_delay out $axi_outputs  0.40 0.05
core_port_delay out $irq_outputs  0.40 0.05
core_port_delay in  $unit_inputs  0.40 0.05
core_port_delay out $unit_outputs 0.40 0.05

# TDM PORTS
# The lines are sampled on the rising edge of the bit clock, and the ADC and the board take up to
# 30% of its period.
if {[llength $tdm_inputs] > 0} {
  set_input_delay -clock tdm_bclk -max [expr {$bclk_period * 0.30}] $tdm_inputs
  set_input_delay -clock tdm_bclk -min [expr {$bclk_period * 0.05}] $tdm_inputs
}

# RESETS
# Both resets are asserted asynchronously and released through eu_rst_sync, so each reset port
# reaches only the reset pins of synchronizer flops (every instance is named *rst_sync*). Paths
# from the ports into and through those pins are cut, and any other path from a reset port stays
# timed against the port's delays below.
core_port_delay in [get_ports -quiet rst_ni] 0.40 0.05
set tdm_reset [get_ports -quiet tdm_rst_ni]
if {[llength $tdm_reset] > 0 && [llength $bclk_port] > 0} {
  set_input_delay -clock tdm_bclk -max [expr {$bclk_period * 0.30}] $tdm_reset
  set_input_delay -clock tdm_bclk -min [expr {$bclk_period * 0.05}] $tdm_reset
}
if {[llength $reset_ports] > 0} {
  set reset_sync_pins [get_pins -quiet -hierarchical {*rst_sync*/RESETN *rst_sync*/SETN}]
  if {[llength $reset_sync_pins] == 0} {
    error "no reset pin of a reset synchronizer found"
  }
  set_false_path -from $reset_ports -to $reset_sync_pins
  set_false_path -from $reset_ports -through $reset_sync_pins
}
