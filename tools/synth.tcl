# =============================================================================
# synth.tcl : gatesyn synthesis of the block or one unit
# =============================================================================

# Settings from the environment
proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# File lists, read here because a script takes no -F flag
proc expand_list {list_file} {
  set words {}
  set base [file dirname [file normalize $list_file]]
  set handle [open $list_file r]
  set text [read $handle]
  close $handle
  regsub -all {//[^\n]*} $text "" text
  regsub -all {#[^\n]*} $text "" text
  set pending ""
  foreach word [regexp -all -inline {\S+} $text] {
    set word [subst -nocommands -nobackslashes [regsub -all {\$(\w+)} $word {$::env(\1)}]]
    if {$pending ne ""} {
      set path [expr {[file pathtype $word] eq "absolute" ? $word : [file join $base $word]}]
      if {$pending eq "-F" || $pending eq "-f"} {
        lappend words {*}[expand_list $path]
      } else {
        lappend words $pending $path
      }
      set pending ""
    } elseif {$word in {-F -f -I -v -y}} {
      set pending $word
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend words -I [file join $base $dir] }
      }
    } elseif {[string match +* $word] || [string match -* $word]} {
      puts "synth: ignored in $list_file: $word"
    } else {
      lappend words [expr {[file pathtype $word] eq "absolute" ? $word : [file join $base $word]}]
    }
  }
  return $words
}

set top      [setting SYN_TOP]
set out      [setting SYN_OUT build/syn/$top]
set paths    [setting SYN_PATHS 10]
set reset    [setting SYN_RESET rst_n]
set effort   [setting SYN_EFFORT high]
set keep     [setting SYN_KEEP]
set stages   [setting SYN_STAGES]
set boxes    [setting SYN_BOXES]
file mkdir $out

set_thread_count [setting SYN_THREADS 1]

# =============================================================================
# Libraries
# =============================================================================

foreach lib [setting SYN_LIBS] {
  read_liberty $lib
}
set dont_use [setting SYN_DONT_USE]
if {$dont_use ne ""} {
  set_dont_use -quiet $dont_use
}
foreach lef [setting SYN_LEFS] {
  read_lef $lef
}

# =============================================================================
# Design
# =============================================================================

set files {}
set includes [setting SYN_INCLUDE]
set words {}
foreach source [setting SYN_SOURCES] {
  if {[file extension $source] eq ".f"} {
    lappend words {*}[expand_list $source]
  } else {
    lappend words $source
  }
}
for {set i 0} {$i < [llength $words]} {incr i} {
  set word [lindex $words $i]
  switch -- $word {
    -I      { lappend includes [lindex $words [incr i]] }
    -v - -y { incr i }
    default { lappend files $word }
  }
}

set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach module $boxes {
  lappend read_options -blackbox $module
}
if {$reset ne ""} {
  set_reset_inputs $reset
}

# Units kept in place time each port as it stands in the block
if {$keep ne ""} {
  set_keep_hierarchy -in_place {*}$keep
}

# Registers keep their polarity so that the equivalence checker can pair them
if {$stages ne ""} {
  set_design_rules -same_polarity
}

read_rtl {*}$read_options $files
link_design $top

foreach sdc [setting SYN_SDC] {
  read_sdc $sdc
}

# =============================================================================
# Build and report
# =============================================================================

if {$stages ne ""} {
  file mkdir $stages
  synthesize -effort $effort -stages $stages
} else {
  synthesize -effort $effort
}

report_results                             > $out/results.rpt
report_checks -path_count $paths           > $out/timing.rpt
report_checks -path_count 200 -format end  > $out/endpoints.rpt
report_estimate -path_count 4              > $out/estimate.rpt
report_cell_usage -flat                    > $out/cells.rpt
report_memories                            > $out/memories.rpt
write_netlist -flat $out/$top.v
if {$keep ne ""} {
  report_borders > $out/borders.rpt
  write_netlist $out/$top.hier.v
}

# Latest path into each named group of registers or ports, before buffering
set focus [setting SYN_FOCUS]
if {$focus ne ""} {
  file delete $out/focus.rpt
  foreach pattern $focus {
    report_checks -to $pattern -path_count 1 > $out/focus_part.rpt
    set handle [open $out/focus_part.rpt r]
    set text [read $handle]
    close $handle
    set handle [open $out/focus.rpt a]
    puts $handle "Paths to $pattern"
    puts $handle $text
    close $handle
  }
  file delete $out/focus_part.rpt
}

# Worst slack by the layout estimate, and by plain timing before buffering
set handle [open $out/estimate.rpt r]
set estimate 1e30
foreach {match value} [regexp -all -inline {slack (-?[0-9.]+)} [read $handle]] {
  set estimate [expr {min($estimate, $value)}]
}
close $handle
set slack [worst_slack -max]

set handle [open $out/summary.txt w]
puts $handle [format "%-32s %10.1f ps" "worst setup slack" $estimate]
puts $handle [format "%-32s %10.1f ps" "slack before buffering" $slack]
puts $handle [format "%-32s %10.1f ps" "negative total before buffering" [total_negative_slack -max]]
close $handle
puts "synth: $top worst setup slack [format %.1f $estimate] ps"
