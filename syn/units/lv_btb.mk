# =============================================================================
# lv_btb.mk : floorplan settings of the BTB layout
# =============================================================================

# The register-file macros of the indirect predictor carry 212 pins on one edge,
# one on every M4 track, and the router needs about 30 um of free routing in
# front of that edge. With a 10 um halo two of them faced another macro within
# 11 to 20 um and the router left 524 spacing faults there. The macros keep
# 30 um clear on both vertical edges, where the pins sit, so any two of them
# stay at least that far apart whichever way they are flipped.
export MACRO_PLACE_HALO      = 30 10
export CORE_UTILIZATION      = 30
export PLACE_DENSITY         = 0.55
