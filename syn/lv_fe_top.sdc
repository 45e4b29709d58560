# =============================================================================
# lv_fe_top.sdc : clock and port constraints, times in ps
# =============================================================================

set clock_period 2500
set input_max    1000
set input_min    50
set output_max   1000
set output_min   50
set reset_max    1000
set reset_min    50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays are placed on a virtual clock of the same period, so that a budget counts from
# the edge at the registers on both sides of an interface and not from the clock source.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty 50 [get_clocks clk_io]

# Port budgets, data pins only because the reset tree is unbuffered before placement
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -clock clk_io -max $input_max  $data_inputs
set_input_delay  -clock clk_io -min $input_min  $data_inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min $output_min [all_outputs]

# The reset tree is buffered only by placement, so rst_n is timed only where the timing
# reads the unit layouts. It keeps the budget of a data input.
if {[info exists ::env(LV_RESET_TREE)]} {
  set_input_delay -clock clk_io -max $reset_max [get_ports rst_n]
  set_input_delay -clock clk_io -min $reset_min [get_ports rst_n]
}
