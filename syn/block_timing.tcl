# =============================================================================
# block_timing.tcl : assembled unit layouts under the block constraints
# =============================================================================

set corner $::env(LV_CORNER)
set paths  $::env(LV_PATHS)
set_thread_count $::env(LV_THREADS)

# =============================================================================
# Libraries of the corner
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

# =============================================================================
# Unit layouts and the block top
# =============================================================================

# A unit without a routed netlist and parasitics is read as a module of ports alone, so
# that the rest of the block is still timed. The report names it missing.
set layouts [dict create]
foreach unit $::env(LV_UNITS) {
  set base    [file join $::env(LV_PNR_BUILD) $unit results asap7 $unit base]
  set netlist [file join $base 6_final.v]
  set spef    [file join $base 6_final.spef]
  if {[file exists $netlist] && [file exists $spef]} {
    read_verilog $netlist
    dict set layouts $unit [list $netlist $spef]
  } else {
    read_verilog [file join $::env(LV_STUBS) $unit.v]
    dict set layouts $unit {}
  }
}
read_verilog $::env(LV_TOP)
link_design -hier lv_fe_top

# Unit instances of the top, each read with the parasitics of its own layout
set instances [dict create]
foreach child [[[ord::get_db_block] getTopModule] getChildren] {
  set module [[$child getMaster] getName]
  if {[dict exists $layouts $module]} {
    dict lappend instances $module [$child getName]
  }
}

set unit_lines {}
foreach unit [dict keys $layouts] {
  set names [expr {[dict exists $instances $unit] ? [dict get $instances $unit] : {}}]
  set layout [dict get $layouts $unit]
  if {$layout eq ""} {
    lappend unit_lines "unit $unit missing"
    continue
  }
  if {[llength $names] != 1} {
    lappend unit_lines "unit $unit instances [llength $names]"
    continue
  }
  lassign $layout netlist spef
  read_spef -path [lindex $names 0] $spef
  lappend unit_lines "unit $unit [lindex $names 0] read $netlist $spef"
}

# =============================================================================
# Constraints
# =============================================================================

# Hold keeps the margin of the units, because every unit's routed tree is propagated
read_sdc $::env(LV_ROOT)/syn/lv_fe_top.sdc
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]
set_propagated_clock [get_clocks clk]

# Earliest and latest clock arrival at the registers of each unit
proc tree_arrivals {} {
  set trees [dict create]
  foreach pin [all_registers -clock_pins] {
    set instance [lindex [split [get_full_name $pin] /] 0]
    set low  [get_property $pin arrival_min_rise]
    set high [get_property $pin arrival_max_rise]
    if {[dict exists $trees $instance]} {
      lassign [dict get $trees $instance] was_low was_high
      set low  [expr {min($low, $was_low)}]
      set high [expr {max($high, $was_high)}]
    }
    dict set trees $instance [list $low $high]
  }
  return $trees
}

# The block port reaches every unit's clock pin without a wire. With balanced clocks, the
# clock root of each unit is delayed so that its latest arrival meets the latest of the
# block, as a block clock tree would balance the units.
set clock_mode $::env(LV_CLOCK)
set offsets [dict create]
if {$clock_mode eq "balanced"} {
  set trees  [tree_arrivals]
  set target 0.0
  dict for {instance range} $trees {
    set target [expr {max($target, [lindex $range 1])}]
  }
  set roots [dict create]
  foreach pin [get_pins -of_objects [get_nets -of_objects [get_ports clk]]] {
    if {![get_property $pin is_hierarchical]} {
      dict lappend roots [lindex [split [get_full_name $pin] /] 0] $pin
    }
  }
  dict for {instance range} $trees {
    set offset [expr {$target - [lindex $range 1]}]
    if {$offset > 0 && [dict exists $roots $instance]} {
      set_assigned_delay -net -from [get_ports clk] -to [dict get $roots $instance] $offset
    }
    dict set offsets $instance $offset
  }
} elseif {$clock_mode ne "direct"} {
  error "block_timing.tcl: unknown clock mode $clock_mode"
}
set trees [tree_arrivals]

# The block port delays count from the edge at the registers, so the port clock takes the
# range of the clock arrivals over every unit's tree
sta::redirect_string_begin
report_clock_latency -clock [get_clocks clk] -digits 1
set text [sta::redirect_string_end]
if {![regexp {\n\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency} $text -> early late]} {
  error "block_timing.tcl: no clock latency of clk"
}
set_clock_latency -source -early $early [get_clocks clk_io]
set_clock_latency -source -late $late [get_clocks clk_io]

# =============================================================================
# Report
# =============================================================================

set handle [open $::env(LV_OUT) w]

proc section {name} {
  puts $::handle "== $name"
}

proc captured {script} {
  sta::redirect_string_begin
  uplevel 1 $script
  return [sta::redirect_string_end]
}

section "block $corner"
foreach line $unit_lines {
  puts $handle $line
}

# Drivers without parasitics inside the laid-out units, and in all. A driver whose net has no
# load has no wire, and no time depends on it.
proc has_load {name} {
  set net [get_nets -quiet -of_objects [get_pins $name]]
  if {$net eq ""} {
    return 0
  }
  foreach pin [get_pins -quiet -of_objects $net] {
    if {![get_property $pin is_hierarchical] && [get_property $pin direction] eq "input"} {
      return 1
    }
  }
  return [expr {[llength [get_ports -quiet -of_objects $net]] > 0}]
}

set text [captured {report_parasitic_annotation -report_unannotated}]
set inside {}
set listing ""
foreach line [split $text "\n"] {
  if {[regexp {^Found \d+ (unannotated|partially)} $line -> listing]} {
    continue
  }
  if {$listing eq "unannotated" && [regexp {^\s*(u_[A-Za-z0-9_]+)/\S+} $line -> instance]} {
    foreach unit [dict keys $instances] {
      if {$instance in [dict get $instances $unit] && [dict get $layouts $unit] ne ""
          && [has_load [string trim $line]]} {
        lappend inside [string trim $line]
      }
    }
  }
}
section "parasitics"
regexp {Found (\d+) unannotated drivers} $text -> unannotated
regexp {Found (\d+) partially unannotated drivers} $text -> partial
puts $handle "unannotated drivers $unannotated"
puts $handle "partially annotated drivers $partial"
puts $handle "unannotated drivers in unit layouts [llength $inside]"
foreach pin [lrange $inside 0 19] {
  puts $handle "unannotated $pin"
}

section "clock"
puts $handle "clock $clock_mode"
puts $handle "clk latency $early early $late late"
foreach instance [lsort [dict keys $trees]] {
  lassign [dict get $trees $instance] low high
  set offset [expr {[dict exists $offsets $instance] ? [dict get $offsets $instance] : 0.0}]
  puts $handle [format "tree %s %.1f early %.1f late %.1f root delay" $instance $low $high $offset]
}

# Every check, with the recovery and removal checks among them
foreach {check delay} {setup max hold min} {
  section $check
  puts $handle "worst slack [format %.1f [worst_slack -$delay]]"
  puts $handle "total negative slack [format %.1f [total_negative_slack -$delay]]"
  puts $handle [captured {
    report_checks -path_delay $delay -group_path_count $paths -digits 1
  }]
  section "$check failing"
  puts $handle [captured {
    report_checks -path_delay $delay -group_path_count 100000 -slack_max 0 -format end -digits 1
  }]
}

# Reset tree from the block port into every unit
set async_pins [all_registers -async_pins]
foreach {check delay} {recovery max removal min} {
  section $check
  puts $handle "reset pins [llength $async_pins]"
  puts $handle [captured {
    report_checks -to $async_pins -path_delay $delay -group_path_count $paths -digits 1
  }]
  section "$check failing"
  puts $handle [captured {
    report_checks -to $async_pins -path_delay $delay -group_path_count 100000 -slack_max 0 \
      -format end -digits 1
  }]
}

# Paths that leave one unit and enter another, the worst into each unit
set unit_outputs {}
set unit_inputs  [dict create]
foreach unit [dict keys $instances] {
  foreach instance [dict get $instances $unit] {
    set prefix [string length $instance/]
    foreach pin [get_pins -of_objects [get_cells $instance]] {
      set port [string range [get_full_name $pin] $prefix end]
      if {$port in {clk rst_n}} {
        continue
      }
      if {[get_property $pin direction] eq "output"} {
        lappend unit_outputs $pin
      } else {
        dict lappend unit_inputs $instance $pin
      }
    }
  }
}
foreach {check delay} {setup max hold min} {
  section "crossing $check"
  foreach instance [lsort [dict keys $unit_inputs]] {
    puts $handle "-- into $instance"
    puts $handle [captured {
      report_checks -path_delay $delay -through $unit_outputs \
        -through [dict get $unit_inputs $instance] -group_path_count $paths \
        -endpoint_path_count 1 -digits 1
    }]
  }
}

section "end"
close $handle
puts "block_timing: $corner written to $::env(LV_OUT)"
