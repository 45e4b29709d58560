# =============================================================================
# lv_btb.mk : floorplan settings of the BTB layout
# =============================================================================

# The macro pins sit on M4 along the macro edges. A 2 um halo packed cells
# against them, and the router left spacing faults in those columns, so the
# macros keep the platform's 10 um halo and the core is less dense.
export MACRO_PLACE_HALO      = 10 10
export CORE_UTILIZATION      = 35
export PLACE_DENSITY         = 0.55
