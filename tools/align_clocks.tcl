# =============================================================================
# align_clocks.tcl : port clocks follow the clock tree
# =============================================================================

# Constraints in every corner's mode first, so each mode follows its own tree
source $::env(LV_SCENE_SDC_TCL)
align_virtual_clocks -follow
