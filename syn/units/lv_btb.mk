# =============================================================================
# lv_btb.mk : floorplan settings of the BTB layout
# =============================================================================

# The register files of the indirect predictor have 212 pins on one edge, one
# on every M4 track, and the router needs about 30 um of free routing there.
# The macro placer left some pin edges facing another macro within 11 to 20 um
# or the pins of the die edge, and the router ended with spacing faults at
# those edges. The macros are placed by script in columns instead, each with a
# pin channel that placement keeps free of cells (syn/units/lv_btb_macros.tcl).
export MACRO_PLACEMENT_TCL   = $(LV_ROOT)/syn/units/lv_btb_macros.tcl
export CORE_UTILIZATION      = 20
export PLACE_DENSITY         = 0.55
