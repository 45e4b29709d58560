# =============================================================================
# port_clock.tcl : port clock latency of each corner at one step
# =============================================================================

# Step name from the flow's hook call
set step ""
for {set level [info level]} {$level > 0} {incr level -1} {
  set call [info level $level]
  if {[lindex $call 0] eq "source_step_tcl"} {
    set step "[string tolower [lindex $call 2]] [string tolower [lindex $call 1]]"
    break
  }
}
if {$step eq ""} {
  error "port_clock.tcl: not called from a step hook"
}

# Latency of clk_io as written for each mode
set handle [open [file join $::env(REPORTS_DIR) port_clock_steps.rpt] a]
foreach scene [get_scenes] {
  set corner [get_name $scene]
  set mode   [sta::scene_mode_name $scene]
  set file   [file join $::env(OBJECTS_DIR) port_clock_$mode.sdc]
  write_sdc -mode $mode $file
  set early ""
  set late  ""
  set source [open $file r]
  foreach line [split [read $source] "\n"] {
    if {![regexp {^set_clock_latency -source (-early |-late )?(-?[0-9.]+) \[get_clocks \{?clk_io\}?\]} \
            $line -> edge value]} {
      continue
    }
    if {$edge ne "-late "} {
      set early $value
    }
    if {$edge ne "-early "} {
      set late $value
    }
  }
  close $source
  if {$early eq "" || $late eq ""} {
    error "port_clock.tcl: no source latency of clk_io in mode $mode"
  }
  puts $handle [format "%-24s %-3s mode %-3s clk_io source latency %.1f early %.1f late" \
                  $step $corner $mode $early $late]
}
close $handle
