# =============================================================================
# kern_taken_mix.S : taken chains of every kind of control transfer
# =============================================================================

#include "lv_test.h"

# A group of nine taken blocks: a compressed jump, a 32-bit and a compressed
# always-taken branch, a call, its return and the jump after it, a block
# with a never-taken branch before its jump, and a jump to a 32-bit target
# that straddles a line end. The first chain is one group and fits the L0
# BTB. The second is eight groups, each with its own leaf, and is served
# from the main BTB. s1 stays zero.

        .macro  TAKEN_GROUP name, next
        .balign 16
\name\()_0:
        c.addi  s2, 1
        c.j     \name\()_1
        .balign 16
        .fill   3, 2, 0x0001
\name\()_1:
        c.addi  s2, 1
        .option push
        .option norvc
        beq     s1, zero, \name\()_2
        .option pop
        .balign 16
        .fill   5, 2, 0x0001
\name\()_2:
        c.addi  s2, 1
        c.beqz  s1, \name\()_3
        .balign 16
\name\()_3:
        c.addi  s2, 1
        jal     \name\()_leaf
        j       \name\()_4
        .balign 16
        .fill   1, 2, 0x0001
\name\()_leaf:
        c.addi  s2, 1
        ret
        .balign 16
        .fill   2, 2, 0x0001
\name\()_4:
        c.addi  s2, 1
        .option push
        .option norvc
        bnez    s1, \name\()_bad
        .option pop
        j       \name\()_5
\name\()_bad:
        j       lv_fail
        .balign 64
        .fill   31, 2, 0x0001
\name\()_5:
        .option push
        .option norvc
        addi    s2, s2, 1
        .option pop
        j       \next
        .endm

        .text
        .globl  test_main
test_main:
        mv      s4, ra
        li      s1, 0
        li      s2, 0
        li      s3, 1000
        TEST_CASE(1)
        j       short_0

# One group
        TAKEN_GROUP short, short_end
        .balign 16
short_end:
        addi    s3, s3, -1
        bnez    s3, short_0

        li      t0, 7 * 1000
        bne     s2, t0, lv_fail

# Eight groups
        TEST_CASE(2)
        li      s2, 0
        li      s3, 200
        j       long0_0

        TAKEN_GROUP long0, long1_0
        TAKEN_GROUP long1, long2_0
        TAKEN_GROUP long2, long3_0
        TAKEN_GROUP long3, long4_0
        TAKEN_GROUP long4, long5_0
        TAKEN_GROUP long5, long6_0
        TAKEN_GROUP long6, long7_0
        TAKEN_GROUP long7, long_end
        .balign 16
long_end:
        addi    s3, s3, -1
        bnez    s3, long0_0

        li      t0, 8 * 7 * 200
        bne     s2, t0, lv_fail
        mv      ra, s4
        li      a0, 0
        ret
