# =============================================================================
# scenes.tcl : one timing mode and one scene for each corner
# =============================================================================

source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# Each corner gets a mode of its own, so that the port clock can take the latency of
# that corner's tree. The flow's Liberty step would put every corner in one mode, so it
# is left with no corners and no libraries, and the hook of each step restores both.
set corners $::env(CORNERS)
foreach corner $corners {
  set_mode $corner
}
foreach corner $corners {
  foreach file $::env(${corner}_LIB_FILES) {
    read_liberty $file
  }
}
foreach corner $corners {
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}
set_mode [lindex $corners 0]

set ::env(LV_CORNERS)   $::env(CORNERS)
set ::env(LV_LIB_FILES) $::env(LIB_FILES)
set ::env(CORNERS)      ""
set ::env(LIB_FILES)    ""
