# =============================================================================
# lv_btb_macros.tcl : BTB macro columns with pin channels
# =============================================================================

# Every macro is placed R0 or MX, so its pins face west. A channel west of each
# stack of macros is kept free of cells as the router's room for the pins,
# wider for the register files, whose pins fill every M4 track.
set block   [ord::get_db_block]
set core    [$block getCoreArea]
set core_lx [ord::dbu_to_microns [$core xMin]]
set core_ly [ord::dbu_to_microns [$core yMin]]
set core_ux [ord::dbu_to_microns [$core xMax]]
set core_uy [ord::dbu_to_microns [$core yMax]]

# Layout values, um
set edge_room     40.0
set ram_channel   20.0
set file_channel  32.0
set stack_gap     0.480
set track_pitch   0.048
set track_offset  0.024
set site_width    0.054
set column_step   0.432
set strap_pitch   5.4
set strap_middle  0.396

# Macro groups, west to east
set ways  {}
set files {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {$master eq "fakeregfile_128x64"} {
    lappend files [$inst getName]
  } elseif {[string match "fakeram7_*" $master]} {
    lappend ways [$inst getName]
  }
}
set ways  [lsort -dictionary $ways]
set files [lsort -dictionary $files]

proc macro_size {name} {
  set master [[[ord::get_db_block] findInst $name] getMaster]
  return [list [ord::dbu_to_microns [$master getWidth]] [ord::dbu_to_microns [$master getHeight]]]
}

proc snap {value step offset} {
  return [expr {$offset + ceil(($value - $offset) / $step) * $step}]
}

# Columns of the way RAMs as tall as the core allows, the register files in one
set height      [expr {$core_uy - $core_ly - 2 * $edge_room}]
lassign [macro_size [lindex $ways 0]] ram_w ram_h
set per_column  [expr {int(($height + $stack_gap) / ($ram_h + $stack_gap))}]
set columns     {}
for {set first 0} {$first < [llength $ways]} {incr first $per_column} {
  lappend columns [list $ram_channel [lrange $ways $first [expr {$first + $per_column - 1}]]]
}
set middle  [expr {[llength $columns] / 2}]
set columns [linsert $columns $middle [list $file_channel $files]]

# Half of the columns stand at the west side of the core and half at the east
# side, so that the cells keep the middle
proc place_column {column x} {
  global stack_gap track_pitch track_offset core_ly core_uy
  lassign $column channel names
  lassign [macro_size [lindex $names 0]] width height
  set stack [expr {[llength $names] * ($height + $stack_gap) - $stack_gap}]
  set y [snap [expr {$core_ly + ($core_uy - $core_ly - $stack) / 2}] $track_pitch $track_offset]
  set y_first $y
  set flip 0
  foreach name $names {
    place_macro -macro_name $name -location [list $x $y] -orientation [expr {$flip ? "MX" : "R0"}]
    set flip [expr {!$flip}]
    set y [snap [expr {$y + $height + $stack_gap}] $track_pitch $track_offset]
  }

  # Pin channel, kept free of cells by placement. The blockage is soft, because
  # the tap and edge cells of the rows are placed in it before the cells.
  set block [ord::get_db_block]
  set blockage [odb::dbBlockage_create $block \
    [ord::microns_to_dbu [expr {$x - $channel}]] [ord::microns_to_dbu $y_first] \
    [ord::microns_to_dbu $x] [ord::microns_to_dbu [expr {$y - $stack_gap}]]]
  $blockage setSoft
}

# The M5 straps of the power grid come in pairs every 5.4 um from the core edge.
# A pair just west of the register files leaves one M5 track free along their
# pins, too little for the router to leave them without spacing faults. Their
# column is moved east, in steps common to the sites and the M5 tracks, until
# its pin edge lies within half a step of the middle between two pairs.
proc clear_of_straps {x} {
  global column_step strap_pitch strap_middle core_lx
  set target [expr {$strap_middle + $strap_pitch / 2}]
  for {set step 0} {$step * $column_step < $strap_pitch} {incr step} {
    set edge  [expr {$x + $step * $column_step}]
    set phase [expr {fmod($edge - $core_lx, $strap_pitch)}]
    if {abs($phase - $target) <= $column_step / 2} {
      return $edge
    }
  }
  error "lv_btb_macros: no place between the power straps"
}

set west [lrange $columns 0 $middle]
set east [lrange $columns [expr {$middle + 1}] end]

set x [expr {$core_lx + $edge_room}]
foreach column $west {
  lassign $column channel names
  lassign [macro_size [lindex $names 0]] width
  set x [snap [expr {$x + $channel}] $site_width $core_lx]
  if {$names eq $files} {
    set x [clear_of_straps $x]
  }
  place_column $column $x
  set x [expr {$x + $width}]
}
set west_end $x

set x [expr {$core_ux - $edge_room}]
foreach column [lreverse $east] {
  lassign $column channel names
  lassign [macro_size [lindex $names 0]] width
  set x [snap [expr {$x - $width}] $site_width $core_lx]
  if {$x - $channel < $west_end} {
    error "lv_btb_macros: the macro columns do not fit in the core's width"
  }
  place_column $column $x
  set x [expr {$x - $channel}]
}
