# =============================================================================
# corners.tcl : per-corner slack and routed nets of the final layout
# =============================================================================

set reports $::env(REPORTS_DIR)

# =============================================================================
# Port clock of each corner
# =============================================================================

# A neighbour runs at the same corner as this unit, so each corner is checked with the
# range of its own tree. The latency is set here from the tree and not left to follow it,
# and each corner's scene is made current first, because each has a mode of its own.
proc tree_latency {corner} {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks clk] -scenes $corner -digits 1
  set text [sta::redirect_string_end]
  if {![regexp {\n\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency} $text -> early late]} {
    error "corners.tcl: no clock latency at $corner"
  }
  return [list $early $late]
}

if {[info exists ::env(LV_PORT_CLOCK_HOLD_TCL)]} {
  source $::env(LV_PORT_CLOCK_HOLD_TCL)
}
set latency_report [open $reports/6_port_clock.rpt w]

# Setup and hold at each corner
foreach corner $::env(CORNERS) {
  set_scene $corner
  lassign [tree_latency $corner] early late
  set_clock_latency -source -early $early [get_clocks clk_io]
  set_clock_latency -source -late $late [get_clocks clk_io]
  puts $latency_report "$corner clk_io source latency $early early $late late"
  foreach {check delay} {setup max hold min} {
    set base $reports/6_${corner}_${check}
    report_checks -scenes $corner -path_delay $delay -group_path_count 5 \
      -fields {fanout} -digits 1 > $base.rpt
    report_checks -scenes $corner -path_delay $delay -group_path_count 100000 \
      -slack_max 0 -format end -digits 1 > ${base}_failing.rpt
  }
}

close $latency_report

# Signal nets with two or more pins and no wire
set nets 0
set open 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr open
  }
}
set handle [open $reports/6_routed.rpt w]
puts $handle "signal nets $nets"
puts $handle "unrouted nets $open"
close $handle
