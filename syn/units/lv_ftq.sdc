# =============================================================================
# lv_ftq.sdc : output loads of the FTQ layout
# =============================================================================

# The full flush enters eight units, whose input pins and port wires load it with
# 61.5 fF in the assembled layouts without lv_bpd. Laid out without a load, the net
# was driven into the block from the last of its hold buffers, a BUFx2 cell, and
# took 220 ps there. The figure leaves room for lv_bpd and the wires between units.
set_load 80 [get_ports lv_flush_all]
