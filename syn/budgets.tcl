# =============================================================================
# budgets.tcl : times at the unit ports of the block netlist
# =============================================================================

set platform $::env(LV_PLATFORM)
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef $::env(LV_MACRO_LEFS) {
  read_lef $lef
}
foreach lib $::env(LV_LIBS) {
  read_liberty $lib
}
read_verilog $::env(LV_NETLIST)
link_design lv_fe_top
read_sdc $::env(LV_ROOT)/syn/lv_fe_top.sdc
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

# High-fanout nets are left unbuffered by synthesis, which would put every port behind
# them far past the cycle, so they are buffered first
repair_design

# One line of times for each pin of each unit instance
set handle [open $::env(LV_OUT) w]
foreach inst [get_cells u_*] {
  foreach pin [get_pins -of_objects $inst] {
    set name [get_full_name $pin]
    set direction [get_property $pin direction]
    sta::redirect_string_begin
    if {$direction eq "input"} {
      report_arrival $pin
    } else {
      report_required $pin
    }
    puts $handle "$name $direction [string trim [sta::redirect_string_end]]"
  }
}
close $handle
