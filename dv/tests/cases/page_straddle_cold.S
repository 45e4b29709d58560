# =============================================================================
# page_straddle_cold.S : page-end straddler redirects without L0 warm-up
# =============================================================================

# The program of page_straddle_jump without its warm-up rounds. The first
# redirects into each site find the block in the main BTB only, so p1 makes
# the block straddle after it was fetched.

#define WARM 0
#include "page_straddle_jump.S"
