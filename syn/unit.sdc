# =============================================================================
# unit.sdc : clock and port budgets of one unit, times in ps
# =============================================================================

set clock_period  2500
set setup_margin  50
set hold_margin   20
set default_max   1000
set default_min   50
set reset_max     1000
set reset_min     50

# Hold keeps a smaller margin than setup, because the routed clock tree is propagated and
# jitter does not act between the launch and capture of the same edge.
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $setup_margin [get_clocks clk]
set_clock_uncertainty -hold  $hold_margin  [get_clocks clk]

# Port delays are placed on a virtual clock of the same period, so that a budget counts from
# the edge at the registers on both sides of an interface and not from the clock source.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty -setup $setup_margin [get_clocks clk_io]
set_clock_uncertainty -hold  $hold_margin  [get_clocks clk_io]

# =============================================================================
# Data ports
# =============================================================================

# Each row of budgets.tsv gives the delays of one port group of one unit, taken from the
# block run. A row of one bit follows the row of its port and replaces its delays. A port
# that no row names keeps the 40% budget of the block. The row of rst_n is kept for the
# reset below.
# current_design gives an object in synthesis and a name in the router
set design  [current_design]
catch {set design [get_name $design]}
set budgets [file join $::env(LV_ROOT) syn budgets.tsv]
set data_inputs  [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

set_input_delay  -clock clk_io -max $default_max $data_inputs
set_input_delay  -clock clk_io -min $default_min $data_inputs
set_output_delay -clock clk_io -max $default_max $data_outputs
set_output_delay -clock clk_io -min $default_min $data_outputs

set handle [open $budgets r]
foreach line [split [read $handle] "\n"] {
  if {[string match "#*" $line] || [llength [split $line "\t"]] < 5} {
    continue
  }
  lassign [split $line "\t"] unit port max min
  if {$unit ne $design} {
    continue
  }
  if {$port eq "rst_n"} {
    set reset_max $max
    set reset_min $min
    continue
  }
  if {[string match {*\[*} $port]} {
    set ports [get_ports -quiet $port]
  } else {
    set ports [get_ports -quiet [list $port $port\[*\]]]
  }
  if {[llength $ports] == 0} {
    continue
  }
  if {[get_property [lindex $ports 0] direction] eq "input"} {
    set_input_delay  -clock clk_io -max $max $ports
    set_input_delay  -clock clk_io -min $min $ports
  } else {
    set_output_delay -clock clk_io -max $max $ports
    set_output_delay -clock clk_io -min $min $ports
  }
}
close $handle

# =============================================================================
# Reset
# =============================================================================

# The reset tree is buffered only by placement, so synthesis leaves rst_n untimed. In the
# block rst_n comes straight from the top-level port and keeps that port's budget, with
# the earlier minimum of its row.
if {![info exists ::env(LV_SYNTHESIS)]} {
  set_input_delay -clock clk_io -max $reset_max [get_ports rst_n]
  set_input_delay -clock clk_io -min $reset_min [get_ports rst_n]
}

# Output loads that the assembled layouts put on some nets of a unit
set unit_sdc [file join $::env(LV_ROOT) syn units $design.sdc]
if {[file exists $unit_sdc]} {
  source $unit_sdc
}
