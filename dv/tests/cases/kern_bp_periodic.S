# =============================================================================
# kern_bp_periodic.S : branches with periodic outcomes, periods 2 to 32
# =============================================================================

#include "lv_test.h"

# One section for each period runs REPS periods of a fixed pattern on one
# branch. The whole set of sections repeats ROUNDS times. s6 counts the
# set pattern bits met, which the check compares with the pattern weights.

#define REPS    6
#define ROUNDS  3

        .macro  PERIODIC period, pattern
        li      s2, \pattern
        li      s3, \period
        li      s4, REPS * \period
        li      s5, 0
1:      srl     t0, s2, s5
        andi    t0, t0, 1
        beqz    t0, 2f
        addi    s6, s6, 1
2:      addi    s5, s5, 1
        bne     s5, s3, 3f
        li      s5, 0
3:      addi    s4, s4, -1
        bnez    s4, 1b
        .endm

        .text
        .globl  test_main
test_main:
        TEST_CASE(1)
        li      s6, 0
        li      s9, ROUNDS
round:
        PERIODIC 2, 0x1
        PERIODIC 3, 0x5
        PERIODIC 4, 0xb
        PERIODIC 5, 0x0d
        PERIODIC 6, 0x2b
        PERIODIC 7, 0x4d
        PERIODIC 8, 0x96
        PERIODIC 10, 0x2d3
        PERIODIC 12, 0x9a5
        PERIODIC 15, 0x4e2b
        PERIODIC 16, 0xc3a5
        PERIODIC 20, 0x9d2e1
        PERIODIC 24, 0xb1e49c
        PERIODIC 28, 0x6a3c91e
        PERIODIC 31, 0x5b38e1c7
        PERIODIC 32, 0xe4c91b36
        addi    s9, s9, -1
        bnez    s9, round

        li      t0, (1+2+3+3+4+4+4+6+6+8+8+10+12+14+17+16) * REPS * ROUNDS
        CHECKR(s6, t0)
        li      a0, 0
        ret
