# =============================================================================
# budgets.tcl : times at the unit pins of the block netlist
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
link_design -hier lv_fe_top
read_sdc $::env(LV_ROOT)/syn/lv_fe_top.sdc
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

set check        $::env(LV_CHECK)
set fanout_limit $::env(LV_FANOUT_LIMIT)
set buffer_load  [expr {4 * [get_property [lindex [get_lib_pins */BUFx4_ASAP7_75t_R/A] 0] capacitance]}]

# =============================================================================
# High-fanout nets
# =============================================================================

# Synthesis leaves nets of many sinks unbuffered for placement, and their whole pin load
# would put every pin behind them far past the cycle. Buffering the block netlist took over
# 50 minutes without finishing a pass, so such nets are given the load of a tree root
# instead. For earliest times the net carries no load, a bound below any tree, so the hold
# budgets err on the safe side. For latest times the driver carries four buffer inputs,
# the first level of a tree of fan-out four, and the further levels are not counted.
set trees 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND CLOCK RESET}} {
    continue
  }
  set name [$net getName]
  if {$name eq "rst_n" || [$net getITermCount] + [$net getBTermCount] - 1 <= $fanout_limit} {
    continue
  }
  if {$check eq "min"} {
    set_load -subtract_pin_load 0 [get_nets $name]
  } else {
    set_load -subtract_pin_load $buffer_load [get_nets $name]
  }
  incr trees
}
puts "budgets: $trees nets over $fanout_limit sinks"

# =============================================================================
# Unit pins
# =============================================================================

# Hierarchical pins have no times of their own, so each unit port is timed at the cells
# inside the unit on its net: an input at its loads, which see the arrival of the driver
# without wires, and an output at its driver, whose required time also holds the loads
# inside the unit and so errs on the safe side. Times are min:max pairs.
proc leaf_pin {net direction} {
  foreach pin [get_pins -quiet -of_objects $net] {
    if {![get_property $pin is_hierarchical] && [get_property $pin direction] eq $direction} {
      return $pin
    }
  }
  return ""
}

# Required times are found for the whole graph at once, because a query of one pin alone
# searched its fanout again each time
sta::find_requireds

set handle [open $::env(LV_OUT) w]
set count 0
set untimed 0
foreach inst [get_cells u_*] {
  set unit [get_full_name $inst]

  # The leaf cells of the units match the pattern too, by their flat names
  if {[string first / $unit] >= 0} {
    continue
  }
  foreach pin [get_pins -of_objects $inst] {
    set direction [get_property $pin direction]
    set net [get_nets -quiet [get_full_name $pin]]
    set leaf ""
    if {$net ne ""} {
      set leaf [leaf_pin $net [expr {$direction eq "input" ? "input" : "output"}]]
    }
    set text ""
    if {$leaf ne ""} {
      sta::redirect_string_begin
      if {$direction eq "input"} {
        report_arrival $leaf
      } else {
        report_required $leaf
      }
      set text [join [split [string trim [sta::redirect_string_end]] \n] { }]
    }
    if {$text eq ""} {
      incr untimed
    }
    puts $handle "[get_full_name $pin] $direction $text"
    incr count
  }
}
close $handle
puts "budgets: $count unit pins, $untimed without a time"
