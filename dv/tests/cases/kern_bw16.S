# =============================================================================
# kern_bw16.S : bandwidth loop with 16 taken branches per pass
# =============================================================================

#define BW_BLOCKS      16
#define BW_ITERATIONS  400

#include "kern_bw.inc"
