# =============================================================================
# kern_bp_loops.S : counted loops with constant trip counts 3 to 60
# =============================================================================

#include "lv_test.h"

# Eighteen loops, each with its own constant trip count, run one after the
# other in every round. After the first rounds only the loop exits are hard,
# and a loop predictor that has learned the trip counts predicts them. s6
# counts the loop bodies.

#define ROUNDS  40

        .macro  COUNTED trip
        li      t1, \trip
1:      addi    s6, s6, 1
        xor     s7, s7, t1
        addi    t1, t1, -1
        bnez    t1, 1b
        .endm

        .text
        .globl  test_main
test_main:
        TEST_CASE(1)
        li      s6, 0
        li      s7, 0
        li      s9, ROUNDS
round:
        COUNTED 3
        COUNTED 4
        COUNTED 5
        COUNTED 6
        COUNTED 7
        COUNTED 8
        COUNTED 10
        COUNTED 12
        COUNTED 15
        COUNTED 17
        COUNTED 20
        COUNTED 24
        COUNTED 30
        COUNTED 36
        COUNTED 45
        COUNTED 50
        COUNTED 55
        COUNTED 60
        addi    s9, s9, -1
        bnez    s9, round

        CHECK(s6, (3+4+5+6+7+8+10+12+15+17+20+24+30+36+45+50+55+60) * ROUNDS)
        li      a0, 0
        ret
