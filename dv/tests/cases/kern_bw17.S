# =============================================================================
# kern_bw17.S : bandwidth loop with 17 taken branches per pass
# =============================================================================

#define BW_BLOCKS      17
#define BW_ITERATIONS  376

#include "kern_bw.inc"
