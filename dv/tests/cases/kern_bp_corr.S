# =============================================================================
# kern_bp_corr.S : branch correlated with one 121 branches earlier
# =============================================================================

#include "lv_test.h"

# Each iteration draws a random bit, branches on it, runs a counted loop of
# FILLER iterations and then branches on the same bit again. The first
# branch cannot be predicted, about one misprediction in every two
# iterations of FILLER + 3 conditional branches. The second branch can only
# be predicted from the global history, where the first lies FILLER + 1
# conditional branches back. s6 and s7 count the taken outcomes of the two
# branches and must agree.

#define ITERATIONS  400
#define FILLER      120

        .text
        .globl  test_main
test_main:
        TEST_CASE(1)
        li      s2, 0x9e3779b97f4a7c15
        li      s4, ITERATIONS
        li      s6, 0
        li      s7, 0
iteration:
        XORSHIFT(s2)
        srli    s3, s2, 29
        andi    s3, s3, 1
        beqz    s3, 1f
        addi    s6, s6, 1
1:      li      t2, FILLER
2:      addi    a1, a1, 3
        addi    t2, t2, -1
        bnez    t2, 2b
        beqz    s3, 3f
        addi    s7, s7, 1
3:      addi    s4, s4, -1
        bnez    s4, iteration

        CHECKR(s6, s7)
        beqz    s6, lv_fail
        li      a0, 0
        ret
