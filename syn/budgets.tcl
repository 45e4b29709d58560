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

# Hierarchical pins have no times of their own, so each unit port is timed at the leaf pins
# of its net. The arrival is that of the driver, which every load shares without wires. The
# required time of an input is the tightest over the loads inside the unit, and that of an
# output the tightest over the loads outside it, so that each side is timed against its own
# part of the net. Times are the earliest and latest over rise and fall.
# The net outside the unit, found again by its name, gives the leaf pins of every unit on it
proc leaf_pins {pin} {
  set net [get_nets -quiet -of_objects $pin]
  if {$net eq ""} {
    return {}
  }
  set net [get_nets -quiet [get_full_name $net]]
  set leaves {}
  foreach leaf [get_pins -quiet -of_objects $net] {
    if {![get_property $leaf is_hierarchical]} {
      lappend leaves $leaf
    }
  }
  return $leaves
}

proc pin_value {pin property} {
  set value [get_property $pin $property]
  if {$value eq "" || abs($value) > 1e20} {
    return ""
  }
  return $value
}

# Latest arrival and setup required time, or earliest arrival and hold required time
proc pin_times {source loads} {
  set limit [expr {$::check eq "max" ? "min" : "max"}]
  set arrival ""
  foreach edge {rise fall} {
    set value [pin_value $source arrival_${::check}_$edge]
    if {$value ne "" && ($arrival eq "" || ($::check eq "max" ? $value > $arrival : $value < $arrival))} {
      set arrival $value
    }
  }
  set required ""
  foreach load $loads {
    foreach edge {rise fall} {
      set time  [pin_value $load arrival_${::check}_$edge]
      set slack [pin_value $load slack_${::check}_$edge]
      if {$time eq "" || $slack eq ""} {
        continue
      }
      set value [expr {$::check eq "max" ? $time + $slack : $time - $slack}]
      if {$required eq "" || ($limit eq "min" ? $value < $required : $value > $required)} {
        set required $value
      }
    }
  }
  return [list $arrival $required]
}

# Every net out of a unit carries a fixed delay at the slow corner to its loads outside the
# unit, for the port buffers and wires that the two layouts add, so that a short path through
# a unit between two such nets is budgeted room for them. Each side takes half of it at the
# port. A load behind a buffer of the top sees the whole delay before that buffer.
set crossing [expr {$check eq "max" ? $::env(LV_CROSSING) : 0}]
set crossed [dict create]
if {$crossing > 0} {
  foreach inst [get_cells u_*] {
    set unit [get_full_name $inst]
    if {[string first / $unit] >= 0} {
      continue
    }
    foreach pin [get_pins -of_objects $inst] {
      if {[get_property $pin direction] ne "output"} {
        continue
      }
      set leaves [leaf_pins $pin]
      set driver ""
      foreach leaf $leaves {
        if {[get_property $leaf direction] eq "output"} {
          set driver $leaf
        }
      }
      if {$driver eq ""} {
        continue
      }
      foreach leaf $leaves {
        set name [get_full_name $leaf]
        if {[get_property $leaf direction] eq "input" && ![string match $unit/* $name]} {
          set_assigned_delay -net -from $driver -to $leaf $crossing
          dict set crossed [get_full_name $driver] 1
        }
      }
    }
  }
}
puts "budgets: [dict size $crossed] unit outputs with the crossing delay"
sta::find_requireds

# Nets that reach a block port through the top's own cells alone, forward from the inputs
# and back from the outputs
set top_cells {}
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    lappend top_cells $cell
  }
}
proc port_nets {direction} {
  set reached [dict create]
  foreach port [get_ports -quiet *] {
    if {[get_property $port direction] eq $direction && [get_full_name $port] ni {clk rst_n}} {
      dict set reached [get_full_name $port] 1
    }
  }
  set from [expr {$direction eq "input" ? "input" : "output"}]
  set to   [expr {$direction eq "input" ? "output" : "input"}]
  set changed 1
  while {$changed} {
    set changed 0
    foreach cell $::top_cells {
      set pins [get_pins -of_objects $cell]
      set hit 0
      foreach pin $pins {
        set net [get_nets -quiet -of_objects $pin]
        if {$net ne "" && [get_property $pin direction] eq $from && [dict exists $reached [get_full_name $net]]} {
          set hit 1
        }
      }
      if {!$hit} {
        continue
      }
      foreach pin $pins {
        set net [get_nets -quiet -of_objects $pin]
        if {$net ne "" && [get_property $pin direction] eq $to && ![dict exists $reached [get_full_name $net]]} {
          dict set reached [get_full_name $net] 1
          set changed 1
        }
      }
    }
  }
  return $reached
}
set block_nets [dict create input [port_nets input] output [port_nets output]]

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
    set outside [get_nets -quiet -of_objects $pin]
    set edge unit
    if {$outside ne "" && [dict exists [dict get $block_nets $direction] [get_full_name $outside]]} {
      set edge block
    }
    set driver ""
    set loads {}
    foreach leaf [leaf_pins $pin] {
      set inside [string match $unit/* [get_full_name $leaf]]
      if {[get_property $leaf direction] eq "output"} {
        set driver $leaf
      } elseif {$inside == ($direction eq "input")} {
        lappend loads $leaf
      }
    }

    # An output to a block port is held to the required time of its driver, which holds the
    # port's own budget
    if {$direction eq "output" && ($loads eq "" || $edge eq "block") && $driver ne ""} {
      set loads [list $driver]
    }
    # A net driven by a block port has its arrival at the loads
    set source [expr {$driver ne "" ? $driver : [lindex $loads 0]}]
    set times {}
    if {$source ne ""} {
      set times [pin_times $source $loads]
    }
    if {[llength $times] != 2 || "" in $times} {
      set times {}
      incr untimed
    } elseif {$driver ne "" && [dict exists $crossed [get_full_name $driver]]} {
      lassign $times arrival required
      set half [expr {$crossing / 2.0}]
      set times [list [expr {$arrival + $half}] [expr {$required - $half}]]
    }
    puts $handle "[get_full_name $pin] $direction $edge $times"
    incr count
  }
}
close $handle
puts "budgets: $count unit pins, $untimed without a time"
