# =============================================================================
# corners.tcl : per-corner slack and routed nets of the final layout
# =============================================================================

set reports $::env(REPORTS_DIR)

# Setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set base $reports/6_${corner}_${check}
    report_checks -scenes $corner -path_delay $delay -group_path_count 5 \
      -fields {fanout} -digits 1 > $base.rpt
    report_checks -scenes $corner -path_delay $delay -group_path_count 100000 \
      -slack_max 0 -format end -digits 1 > ${base}_failing.rpt
  }
}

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
