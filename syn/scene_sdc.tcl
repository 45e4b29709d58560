# =============================================================================
# scene_sdc.tcl : constraints of the step in the mode of every corner
# =============================================================================

if {![info exists ::env(LV_CORNERS)]} {
  error "scene_sdc.tcl: no corner modes, syn/scenes.tcl did not run"
}
set ::env(CORNERS)   $::env(LV_CORNERS)
set ::env(LIB_FILES) $::env(LV_LIB_FILES)

# The flow reads the constraints into the first mode only
set corners     $::env(CORNERS)
set constraints [file join $::env(OBJECTS_DIR) scene_constraints.sdc]
write_sdc -mode [lindex $corners 0] $constraints
foreach corner [lrange $corners 1 end] {
  read_sdc -mode $corner $constraints
}
